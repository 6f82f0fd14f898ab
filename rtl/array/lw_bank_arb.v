// Grant of one data macro among the two load pipes and the background clients.
module lw_bank_arb #(
    parameter REQS = 8
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [REQS-1:0] req,     // pipe 0, pipe 1, background clients
    input  wire [REQS-1:0] thread,
    input  wire            revoke,  // grant withdrawn after the fact, state kept
    output wire [REQS-1:0] gnt
);

  /* verilator lint_off UNUSEDPARAM */  // shared encodings, most not used here
  `include "lw_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CLIENTS = REQS - 2;
  localparam integer LAST = REQS - 1;
  localparam AGE_W = 4;
  localparam AGE_MAX = 4'd8;

  reg [AGE_W-1:0] age_q[0:CLIENTS-1];
  reg [      2:0] ptr_q[0:1];
  reg             pref_q;

  // A build without the atomics client (a unit bench with fewer clients) has no priority.
  localparam PRIO = 2 + LW_BG_ATOMIC;
  localparam [REQS-1:0] PRIO_GNT = (PRIO < REQS) ? ({{(REQS - 1) {1'b0}}, 1'b1} << PRIO) : {REQS{1'b0}};

  wire prio;

  // The atomics client takes the macro whenever it asks, and the others leave their turn
  // state as it was.
  assign prio = |(req & PRIO_GNT);

  // LOAD REQUEST CASES
  // The load requests come late in the cycle, after the DTLB and the tag compare. The pick is
  // made for each of their four values from the background requests and the turn state, and
  // the load requests select one of the four at the end.
  wire [REQS-1:0] case_gnt   [0:3];
  wire [     3:0] case_found;
  wire [     3:0] case_both;
  wire [     3:0] case_thread;
  wire [     2:0] case_winner[0:3];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_case
      localparam [1:0] LOADS = g;

      wire            load_claim;
      reg  [REQS-1:0] cont;
      wire            has_t0;
      wire            has_t1;
      wire            pick_both;
      wire            pick_thread;
      wire [REQS-1:0] elig;
      reg  [REQS-1:0] upper;
      reg             pick_found;
      reg  [     2:0] pick_winner;
      reg  [REQS-1:0] pick;
      integer         c;
      integer         i;

      // CONTENDERS
      assign load_claim = |LOADS;

      // Background waits for macros a load holds this cycle until it has aged. The atomics
      // client is left out, because its request overrides the pick, so its thread does not
      // reach the turn logic.
      always @(*) begin
        cont[1:0] = LOADS;
        for (c = 0; c < CLIENTS; c = c + 1) begin
          cont[2+c] = req[2+c] & (~load_claim | (age_q[c] >= AGE_MAX));
        end
        cont = cont & ~PRIO_GNT;
      end

      // THREAD TURN
      assign has_t0     = |(cont & ~thread);
      assign has_t1     = |(cont & thread);
      assign pick_both       = has_t0 & has_t1;
      assign pick_thread = pick_both ? pref_q : has_t1;
      assign elig       = cont & (pick_thread ? thread : ~thread);

      // ROUND ROBIN INSIDE THE THREAD
      always @(*) begin
        for (i = 0; i < REQS; i = i + 1) begin
          upper[i] = elig[i] & (i >= ptr_q[pick_thread]);
        end
        pick_found  = 1'b0;
        pick_winner = 3'd0;
        for (i = REQS - 1; i >= 0; i = i - 1) begin
          if (elig[i] && !(|upper)) begin
            pick_found  = 1'b1;
            pick_winner = i[2:0];
          end
        end
        for (i = REQS - 1; i >= 0; i = i - 1) begin
          if (upper[i]) begin
            pick_found  = 1'b1;
            pick_winner = i[2:0];
          end
        end
        pick = {REQS{1'b0}};
        if (pick_found) begin
          pick[pick_winner] = 1'b1;
        end
      end

      assign case_gnt[g]    = pick;
      assign case_found[g]  = pick_found;
      assign case_both[g]   = pick_both;
      assign case_thread[g] = pick_thread;
      assign case_winner[g] = pick_winner;
    end
  endgenerate

  wire [1:0] load_req = req[1:0];
  wire       found = case_found[load_req];
  wire       both = case_both[load_req];
  wire       sel_thread = case_thread[load_req];
  wire [2:0] winner = case_winner[load_req];

  // The atomics client's grant is its own request, apart from the load requests.
  assign gnt = prio ? PRIO_GNT : case_gnt[load_req];

  // STATE
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pref_q   <= 1'b0;
      ptr_q[0] <= 3'd0;
      ptr_q[1] <= 3'd0;
      for (k = 0; k < CLIENTS; k = k + 1) begin
        age_q[k] <= {AGE_W{1'b0}};
      end
    end else begin
      if (both && !revoke && !prio) begin
        pref_q <= ~sel_thread;
      end
      if (found && !revoke && !prio) begin
        ptr_q[sel_thread] <= (winner == LAST[2:0]) ? 3'd0 : winner + 3'd1;
      end
      for (k = 0; k < CLIENTS; k = k + 1) begin
        if (req[2+k] && !gnt[2+k]) begin
          age_q[k] <= (age_q[k] >= AGE_MAX) ? AGE_MAX : age_q[k] + 4'd1;
        end else begin
          age_q[k] <= {AGE_W{1'b0}};
        end
      end
    end
  end

endmodule
