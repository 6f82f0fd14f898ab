// Store-to-load forwarding search for one load pipe, registered for S3.
module lw_sq_fwd #(
    parameter SQ_ENTRIES = 24,
    parameter SQ_IDX_W   = 5,
    parameter PA_W       = 44
) (
    input wire clk,
    input wire rst_n,

    // LOAD IN S2
    input wire              ld_valid_s2,
    input wire              ld_thread_s2,
    input wire [  PA_W-1:0] ld_pa_s2,
    input wire [       1:0] ld_size_s2,
    input wire [SQ_IDX_W:0] ld_sq_snap_s2,

    // STORE QUEUE STATE
    input wire [     2*SQ_ENTRIES-1:0] sq_store_known,
    input wire [     2*SQ_ENTRIES-1:0] sq_barrier,
    input wire [2*SQ_ENTRIES*PA_W-1:0] sq_pa,
    input wire [     4*SQ_ENTRIES-1:0] sq_size,
    input wire [   128*SQ_ENTRIES-1:0] sq_data,
    input wire [   2*(SQ_IDX_W+1)-1:0] sq_head,

    // S3 RESULT
    output reg        fwd_hit_s3,
    output reg        fwd_partial_s3,
    output reg [63:0] fwd_data_s3,
    output reg        order_replay_s3
);

  localparam SQ_PTR_W = SQ_IDX_W + 1;

  // SNAPSHOT AGE
  // The snapshot carries a wrap bit, so a load dispatched behind a full SQ sees every
  // entry as older.
  wire [SQ_PTR_W-1:0] head = sq_head[ld_thread_s2*SQ_PTR_W+:SQ_PTR_W];
  wire [SQ_IDX_W:0] snap_age = (ld_sq_snap_s2[SQ_IDX_W] == head[SQ_IDX_W]) ?
                               {1'b0, ld_sq_snap_s2[SQ_IDX_W-1:0]} - {1'b0, head[SQ_IDX_W-1:0]} :
                               {1'b0, ld_sq_snap_s2[SQ_IDX_W-1:0]} + SQ_ENTRIES[SQ_IDX_W:0] - {1'b0, head[SQ_IDX_W-1:0]};

  // LOAD BYTES
  wire [6:0] ld_start = {1'b0, ld_pa_s2[5:0]};
  wire [6:0] ld_end = ld_start + (7'd1 << ld_size_s2);

  // PER-SLOT COMPARE
  // Every slot of the load's thread is compared at once. A slot is older when its
  // distance from the head is below the snapshot age.
  reg [SQ_ENTRIES-1:0] older;
  reg [SQ_ENTRIES-1:0] match;
  reg [SQ_ENTRIES-1:0] wrapped;
  reg [SQ_ENTRIES-1:0] slot_covered;
  reg [  SQ_IDX_W:0] slot_age;
  reg [      PA_W-1:0] st_pa;
  reg [           6:0] st_start;
  reg [           6:0] st_end;
  reg [           1:0] st_size;
  reg [       3*SQ_ENTRIES-1:0] slot_shift;
  reg [      64*SQ_ENTRIES-1:0] slot_data;
  reg barrier;

  integer i;

  always @* begin
    barrier = 1'b0;
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      if (i >= head[SQ_IDX_W-1:0]) slot_age = i[SQ_IDX_W:0] - {1'b0, head[SQ_IDX_W-1:0]};
      else slot_age = i[SQ_IDX_W:0] + SQ_ENTRIES[SQ_IDX_W:0] - {1'b0, head[SQ_IDX_W-1:0]};
      older[i]   = slot_age < snap_age;
      wrapped[i] = i < head[SQ_IDX_W-1:0];
      if (ld_thread_s2) begin
        st_pa                = sq_pa[(SQ_ENTRIES+i)*PA_W+:PA_W];
        st_size              = sq_size[2*(SQ_ENTRIES+i)+:2];
        slot_data[64*i+:64]  = sq_data[64*(SQ_ENTRIES+i)+:64];
        match[i]             = sq_store_known[SQ_ENTRIES+i];
        if (older[i] && sq_barrier[SQ_ENTRIES+i]) barrier = 1'b1;
      end else begin
        st_pa                = sq_pa[i*PA_W+:PA_W];
        st_size              = sq_size[2*i+:2];
        slot_data[64*i+:64]  = sq_data[64*i+:64];
        match[i]             = sq_store_known[i];
        if (older[i] && sq_barrier[i]) barrier = 1'b1;
      end
      st_start             = {1'b0, st_pa[5:0]};
      st_end               = st_start + (7'd1 << st_size);
      match[i]             = match[i] && older[i] && st_pa[PA_W-1:6] == ld_pa_s2[PA_W-1:6] &&
                             st_start < ld_end && ld_start < st_end;
      slot_covered[i]      = st_start <= ld_start && ld_end <= st_end;
      slot_shift[3*i+:3]   = ld_start[2:0] - st_start[2:0];
    end
  end

  // YOUNGEST OLDER OVERLAPPING STORE
  // Slots below the head are younger than those at or above it, so the highest match
  // among them wins, and otherwise the highest match at or above the head.
  wire [SQ_ENTRIES-1:0] cand = |(match & wrapped) ? (match & wrapped) : match;
  reg  [SQ_ENTRIES-1:0] pick;
  reg                   seen;
  reg                   hit;
  reg                   covered;
  reg  [           2:0] shift;
  reg  [          63:0] st_data;

  always @* begin
    seen = 1'b0;
    for (i = SQ_ENTRIES - 1; i >= 0; i = i - 1) begin
      pick[i] = cand[i] && ~seen;
      seen    = seen || cand[i];
    end
    hit     = |match;
    covered = 1'b0;
    shift   = 3'd0;
    st_data = 64'd0;
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      covered = covered | (pick[i] & slot_covered[i]);
      shift   = shift | ({3{pick[i]}} & slot_shift[3*i+:3]);
      st_data = st_data | ({64{pick[i]}} & slot_data[64*i+:64]);
    end
  end

  // S3 REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hit_s3      <= 1'b0;
      fwd_partial_s3  <= 1'b0;
      order_replay_s3 <= 1'b0;
    end else begin
      fwd_hit_s3      <= ld_valid_s2 && hit;
      fwd_partial_s3  <= ld_valid_s2 && hit && ~covered;
      order_replay_s3 <= ld_valid_s2 && barrier;
    end
  end

  always @(posedge clk) begin
    fwd_data_s3 <= st_data >> {shift, 3'b000};
  end

endmodule
