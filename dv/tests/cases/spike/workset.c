#include <stdint.h>

// 768 lines (48 KiB) put 12 lines in every set, four more than the ways. One or two words
// per line keep the trace short.
#define LINES 768

static volatile uint64_t buffer[LINES * 8] __attribute__((aligned(64)));
volatile uint64_t result;

int main(void)
{
    uint64_t sum = 0;

    for (int i = 0; i < LINES; i++)
        buffer[i * 8 + (i & 7)] = 0x9e3779b97f4a7c15ull * (uint64_t)(i + 1);

    // signed upper halves, last line first
    for (int i = LINES - 1; i >= 0; i--)
        sum += (uint64_t)(int64_t)((volatile int32_t *)buffer)[i * 16 + (i & 7) * 2 + 1];

    // a stride that visits every line, narrow loads and a read-modify-write
    for (int i = 0; i < LINES; i++) {
        int line = (i * 37) % LINES;
        volatile int16_t *half = (volatile int16_t *)&buffer[line * 8 + (line & 7)];
        sum ^= (uint64_t)(int64_t)half[3];
        if ((i & 3) == 0)
            buffer[line * 8 + ((line + 4) & 7)] = sum;
    }

    for (int i = 0; i < LINES; i += 5)
        sum += buffer[i * 8 + ((i + 4) & 7)];

    result = sum;
    return 0;
}
