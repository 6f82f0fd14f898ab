#include <stdint.h>

#define COUNT 40

struct record {
    int16_t key;
    uint8_t tag;
    int8_t delta;
    uint32_t payload;
};

static struct record table[COUNT];
static struct record copy[COUNT];
static uint8_t text[96] __attribute__((aligned(64))) = "Leeward load-store unit, misaligned copies within a line and signed bytes \x80\x81\xfe\xff";
volatile uint64_t result;

static uint32_t next(uint32_t *state)
{
    *state = *state * 1103515245u + 12345u;
    return *state >> 8;
}

static void insertion_sort(struct record *r, int n)
{
    for (int i = 1; i < n; i++) {
        struct record held = r[i];
        int j = i - 1;
        while (j >= 0 && r[j].key > held.key) {
            r[j + 1] = r[j];
            j--;
        }
        r[j + 1] = held;
    }
}

int main(void)
{
    uint32_t state = 7;
    uint64_t sum = 0;

    for (int i = 0; i < COUNT; i++) {
        uint32_t v = next(&state);
        table[i].key = (int16_t)(v & 0xffff) - 0x4000;
        table[i].tag = (uint8_t)i;
        table[i].delta = (int8_t)(v >> 16);
        table[i].payload = v;
    }
    insertion_sort(table, COUNT);

    for (int i = 0; i < COUNT; i++) {
        volatile struct record *from = &table[i];
        copy[COUNT - 1 - i].key = from->key;
        copy[COUNT - 1 - i].tag = from->tag;
        copy[COUNT - 1 - i].delta = from->delta;
        copy[COUNT - 1 - i].payload = from->payload;
        sum += (uint64_t)(int64_t)from->delta + (uint64_t)(int64_t)from->key;
    }

    for (int i = 0; i < 96; i++)
        sum = sum * 31 + (uint64_t)(int64_t)(int8_t)((volatile uint8_t *)text)[i];

    // unaligned halfword and word reads inside each 64-byte line of the text
    for (int i = 0; i + 4 <= 64; i += 3)
        sum ^= *(volatile uint32_t *)(text + i);
    for (int i = 65; i + 2 <= 96; i += 2)
        sum += *(volatile int16_t *)(text + i);

    result = sum;
    return 0;
}
