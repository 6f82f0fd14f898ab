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

  function [SQ_IDX_W-1:0] idx_add;
    input [SQ_IDX_W-1:0] idx;
    input [SQ_IDX_W-1:0] count;
    reg [SQ_IDX_W:0] sum;
    begin
      sum = {1'b0, idx} + {1'b0, count};
      if (sum >= SQ_ENTRIES[SQ_IDX_W:0]) idx_add = sum[SQ_IDX_W-1:0] - SQ_ENTRIES[SQ_IDX_W-1:0];
      else idx_add = sum[SQ_IDX_W-1:0];
    end
  endfunction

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

  // YOUNGEST OLDER OVERLAPPING STORE
  reg [SQ_IDX_W-1:0] scan_idx;
  reg [SQ_IDX_W:0] scan_ent;
  reg [PA_W-1:0] st_pa;
  reg [6:0] st_start;
  reg [6:0] st_end;
  reg hit;
  reg covered;
  reg [2:0] shift;
  reg [63:0] st_data;
  reg barrier;

  integer k;

  always @* begin
    hit     = 1'b0;
    covered = 1'b0;
    shift   = 3'd0;
    st_data = 64'd0;
    barrier = 1'b0;
    for (k = 0; k < SQ_ENTRIES; k = k + 1) begin
      scan_idx = idx_add(head[SQ_IDX_W-1:0], k[SQ_IDX_W-1:0]);
      scan_ent = ld_thread_s2 ? SQ_ENTRIES[SQ_IDX_W:0] + {1'b0, scan_idx} : {1'b0, scan_idx};
      st_pa    = sq_pa[scan_ent*PA_W+:PA_W];
      st_start = {1'b0, st_pa[5:0]};
      st_end   = st_start + (7'd1 << sq_size[2*scan_ent+:2]);
      if (k < snap_age) begin
        if (sq_barrier[scan_ent]) barrier = 1'b1;
        if (sq_store_known[scan_ent] && st_pa[PA_W-1:6] == ld_pa_s2[PA_W-1:6] && st_start < ld_end &&
            ld_start < st_end) begin
          hit     = 1'b1;
          covered = st_start <= ld_start && ld_end <= st_end;
          shift   = ld_start[2:0] - st_start[2:0];
          st_data = sq_data[64*scan_ent+:64];
        end
      end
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
