// Stride table of one thread: training, LRU replacement and line issue.
module lw_pf_table #(
    parameter LINE_W = 38
) (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire [3:0] degree,

    // TRAINING EVENTS (pipe 0 low)
    input wire [       1:0] ev_valid,
    input wire [2*LINE_W-1:0] ev_line,

    // ISSUE
    output wire              issue_valid,
    output wire [LINE_W-1:0] issue_line
);

  // Only the prefetcher sizes are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = LW_PF_ENTRIES;
  localparam PAIRS = ENTRIES * (ENTRIES - 1) / 2;
  localparam IDX_W = 6;  // line number within a 4 KiB page
  localparam PAGE_W = LINE_W - IDX_W;
  localparam STRIDE_W = IDX_W + 1;

  integer i;
  integer j;

  // Position of the pair (first, second), first below second, in the age bits.
  function integer pair;
    input integer first;
    input integer second;
    begin
      pair = first * (2 * ENTRIES - first - 1) / 2 + second - first - 1;
    end
  endfunction

  // ENTRY STATE
  reg  [ ENTRIES-1:0] valid_q;
  reg  [  PAGE_W-1:0] page_q                  [0:ENTRIES-1];
  reg  [   IDX_W-1:0] last_q                  [0:ENTRIES-1];
  reg  [   IDX_W-1:0] front_q                 [0:ENTRIES-1];
  reg  [STRIDE_W-1:0] stride_q                [0:ENTRIES-1];  // two's complement
  reg  [         1:0] conf_q                  [0:ENTRIES-1];
  reg  [   PAIRS-1:0] older_q;  // set when the lower entry of a pair was used before the upper one

  // EVENTS
  wire                take0 = enable && ev_valid[0];
  wire                take1 = enable && ev_valid[1];
  wire [  PAGE_W-1:0] page0 = ev_line[IDX_W+:PAGE_W];
  wire [  PAGE_W-1:0] page1 = ev_line[LINE_W+IDX_W+:PAGE_W];
  wire [   IDX_W-1:0] idx0 = ev_line[0+:IDX_W];
  wire [   IDX_W-1:0] idx1 = ev_line[LINE_W+:IDX_W];
  wire                same_page = (page0 == page1);
  wire                same_idx = (idx0 == idx1);
  wire [STRIDE_W-1:0] delta_01 = {1'b0, idx1} - {1'b0, idx0};

  // PAGE COMPARES
  reg  [ ENTRIES-1:0] page_hit0;
  reg  [ ENTRIES-1:0] page_hit1;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      page_hit0[i] = valid_q[i] && (page_q[i] == page0);
      page_hit1[i] = valid_q[i] && (page_q[i] == page1);
    end
  end

  // FREE ENTRIES
  // The lowest and the second lowest invalid entries, as one-hot vectors.
  wire [ENTRIES-1:0] free_all = ~valid_q;
  wire [ENTRIES-1:0] free_first = free_all & (~free_all + 1'b1);
  wire [ENTRIES-1:0] free_rest = free_all & ~free_first;
  wire [ENTRIES-1:0] free_second = free_rest & (~free_rest + 1'b1);

  wire any_free = !(&valid_q);
  wire two_free = |free_second;

  // LRU
  // earlier[a][b] is set when entry a was used before entry b, and on the diagonal.
  reg [ENTRIES-1:0] earlier[0:ENTRIES-1];
  reg [ENTRIES-1:0] lru0;
  reg [ENTRIES-1:0] lru1;
  wire [ENTRIES-1:0] use0;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (i < j) earlier[i][j] = older_q[pair(i, j)];
        else if (i > j) earlier[i][j] = !older_q[pair(j, i)];
        else earlier[i][j] = 1'b1;
      end
    end
    for (i = 0; i < ENTRIES; i = i + 1) lru0[i] = &earlier[i];
  end

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) lru1[i] = !use0[i] && (&(earlier[i] | use0));
  end

  // PIPE 0 ENTRY
  wire               hit0 = |page_hit0;
  wire [ENTRIES-1:0] victim0 = any_free ? free_first : lru0;
  wire               alloc0 = take0 && !hit0;
  wire [ENTRIES-1:0] new0 = alloc0 ? victim0 : {ENTRIES{1'b0}};

  assign use0 = !take0 ? {ENTRIES{1'b0}} : hit0 ? page_hit0 : victim0;

  // PIPE 1 ENTRY
  // Pipe 1 sees the entry that pipe 0 has just allocated, and the LRU order with pipe 0's
  // entry made the most recent.
  wire [ENTRIES-1:0] match1 = (new0 & {ENTRIES{same_page}}) | (page_hit1 & ~new0);
  wire               hit1 = |match1;
  wire               any_free1 = alloc0 ? two_free : any_free;
  wire [ENTRIES-1:0] free1 = alloc0 ? free_second : free_first;
  wire [ENTRIES-1:0] victim1 = any_free1 ? free1 : lru1;
  wire               alloc1 = take1 && !hit1;
  wire [ENTRIES-1:0] new1 = alloc1 ? victim1 : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] use1 = !take1 ? {ENTRIES{1'b0}} : hit1 ? match1 : victim1;

  // ISSUE CANDIDATES
  // An entry issues base + stride, where base is front when front is at or beyond last in
  // the stride's direction and last otherwise. The line must stay in the page and lie no
  // more than degree strides beyond last.
  reg [ENTRIES-1:0] can_issue;
  reg [  IDX_W-1:0] next_idx  [0:ENTRIES-1];
  reg               neg;
  reg [  IDX_W-1:0] mag;
  reg               ahead;
  reg [  IDX_W-1:0] base;
  reg [  IDX_W-1:0] gap;
  reg [  IDX_W+1:0] next;  // sign and page overflow above the line number
  reg [    IDX_W:0] reach;
  reg [  IDX_W+3:0] limit;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      neg = stride_q[i][STRIDE_W-1];
      mag = neg ? (~stride_q[i][IDX_W-1:0] + 1'b1) : stride_q[i][IDX_W-1:0];
      ahead = neg ? (front_q[i] <= last_q[i]) : (front_q[i] >= last_q[i]);
      base = ahead ? front_q[i] : last_q[i];
      gap = !ahead ? {IDX_W{1'b0}} : neg ? (last_q[i] - front_q[i]) : (front_q[i] - last_q[i]);
      next = {2'b00, base} + {neg, stride_q[i]};
      reach = {1'b0, gap} + {1'b0, mag};
      limit = degree * mag;
      next_idx[i] = next[IDX_W-1:0];
      can_issue[i] = valid_q[i] && conf_q[i][1] && (mag != {IDX_W{1'b0}}) &&
          (next[IDX_W+1:IDX_W] == 2'b00) && ({3'b000, reach} <= limit);
    end
  end

  // ISSUE PICK
  wire [ENTRIES-1:0] pick = can_issue & (~can_issue + 1'b1);
  reg  [ LINE_W-1:0] pick_line;

  always @* begin
    pick_line = {LINE_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) pick_line = pick_line | ({LINE_W{pick[i]}} & {page_q[i], next_idx[i]});
  end

  wire [ENTRIES-1:0] issued = enable ? pick : {ENTRIES{1'b0}};

  assign issue_valid = |issued;
  assign issue_line  = pick_line;

  // TRAINING
  // Pipe 1's compares are made against both states its entry can be in after pipe 0 (left
  // alone, or used by pipe 0 with idx0 as its last line), and pipe 0's outcome picks one.
  reg  [ENTRIES-1:0] valid_n;
  reg  [ PAGE_W-1:0] page_n   [0:ENTRIES-1];
  reg  [  IDX_W-1:0] last_n   [0:ENTRIES-1];
  reg  [  IDX_W-1:0] front_n  [0:ENTRIES-1];
  reg  [STRIDE_W-1:0] stride_n[0:ENTRIES-1];
  reg  [         1:0] conf_n  [0:ENTRIES-1];

  reg  [STRIDE_W-1:0] delta0;
  reg                 zero0;
  reg                 same0;
  reg                 renew0;
  reg                 lower0;
  reg  [STRIDE_W-1:0] delta1_own;
  reg  [STRIDE_W-1:0] delta1;
  reg                 zero1;
  reg                 equal1;
  reg                 same1;
  reg                 renew1;
  reg                 lower1;
  reg  [STRIDE_W-1:0] stride_a;
  reg  [         1:0] conf_a;
  reg  [   IDX_W-1:0] front_a;
  reg                 front_set;  // the entry or its stride was replaced in this cycle

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      // pipe 0 against the registered entry
      delta0 = {1'b0, idx0} - {1'b0, last_q[i]};
      zero0  = (idx0 == last_q[i]);
      same0  = !zero0 && (delta0 == stride_q[i]);
      renew0 = !zero0 && !same0 && (conf_q[i] == 2'd0);
      lower0 = !zero0 && !same0 && (conf_q[i] != 2'd0);

      // entry after pipe 0
      if (new0[i]) begin
        stride_a  = {STRIDE_W{1'b0}};
        conf_a    = 2'd0;
        front_a   = idx0;
        front_set = 1'b1;
      end else if (use0[i]) begin
        stride_a  = renew0 ? delta0 : stride_q[i];
        conf_a    = same0 ? ((conf_q[i] == 2'd3) ? 2'd3 : conf_q[i] + 2'd1) :
            lower0 ? conf_q[i] - 2'd1 : conf_q[i];
        front_a   = renew0 ? idx0 : front_q[i];
        front_set = renew0;
      end else begin
        stride_a  = stride_q[i];
        conf_a    = conf_q[i];
        front_a   = front_q[i];
        front_set = 1'b0;
      end

      // pipe 1 against the entry as pipe 0 left it
      delta1_own = {1'b0, idx1} - {1'b0, last_q[i]};
      if (use0[i]) begin
        delta1 = delta_01;
        zero1  = same_idx;
        equal1 = new0[i] ? same_idx : renew0 ? (delta_01 == delta0) : (delta_01 == stride_q[i]);
      end else begin
        delta1 = delta1_own;
        zero1  = (idx1 == last_q[i]);
        equal1 = (delta1_own == stride_q[i]);
      end
      same1  = !zero1 && equal1;
      renew1 = !zero1 && !equal1 && (conf_a == 2'd0);
      lower1 = !zero1 && !equal1 && (conf_a != 2'd0);

      // entry after pipe 1
      valid_n[i] = valid_q[i] || new0[i] || new1[i];
      if (new1[i]) begin
        page_n[i]   = page1;
        last_n[i]   = idx1;
        front_n[i]  = idx1;
        stride_n[i] = {STRIDE_W{1'b0}};
        conf_n[i]   = 2'd0;
        front_set   = 1'b1;
      end else if (use1[i]) begin
        page_n[i]   = new0[i] ? page0 : page_q[i];
        last_n[i]   = idx1;
        front_n[i]  = renew1 ? idx1 : front_a;
        stride_n[i] = renew1 ? delta1 : stride_a;
        conf_n[i]   = same1 ? ((conf_a == 2'd3) ? 2'd3 : conf_a + 2'd1) : lower1 ? conf_a - 2'd1 : conf_a;
        front_set   = front_set || renew1;
      end else begin
        page_n[i]   = new0[i] ? page0 : page_q[i];
        last_n[i]   = use0[i] ? idx0 : last_q[i];
        front_n[i]  = front_a;
        stride_n[i] = stride_a;
        conf_n[i]   = conf_a;
      end

      // An issue moves front only when no event replaced the entry or its stride.
      if (issued[i] && !front_set) front_n[i] = next_idx[i];
    end
  end

  // AGE BITS
  reg [PAIRS-1:0] older_n;

  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      for (j = i + 1; j < ENTRIES; j = j + 1) begin
        older_n[pair(i, j)] = use1[i] ? 1'b0 : use1[j] ? 1'b1 : use0[i] ? 1'b0 : use0[j] ? 1'b1 :
            older_q[pair(i, j)];
      end
    end
  end

  // CONTROL STATE
  // The reset value of the age bits is never read, because every entry is allocated, and
  // so written into the order, before the LRU entry is first needed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {ENTRIES{1'b0}};
      older_q <= {PAIRS{1'b1}};
      for (i = 0; i < ENTRIES; i = i + 1) conf_q[i] <= 2'd0;
    end else begin
      valid_q <= valid_n;
      older_q <= older_n;
      for (i = 0; i < ENTRIES; i = i + 1) conf_q[i] <= conf_n[i];
    end
  end

  // ENTRY FIELDS
  // Left out of reset, since the valid bits guard every read.
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      page_q[i]   <= page_n[i];
      last_q[i]   <= last_n[i];
      front_q[i]  <= front_n[i];
      stride_q[i] <= stride_n[i];
    end
  end

endmodule
