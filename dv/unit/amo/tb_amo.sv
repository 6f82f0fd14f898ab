module tb_amo;

  localparam int LINE_W = 38;
  localparam int HOLD = 64;
  localparam int ALU_CASES = 20000;

  // ENCODINGS, as the interface specification gives them
  localparam int F_SWAP = 0;
  localparam int F_ADD = 1;
  localparam int F_XOR = 2;
  localparam int F_AND = 3;
  localparam int F_OR = 4;
  localparam int F_MIN = 5;
  localparam int F_MAX = 6;
  localparam int F_MINU = 7;
  localparam int F_MAXU = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int errors = 0;

  task automatic fail(string what);
    $display("ERROR %s", what);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // ALU UNDER TEST
  logic [ 3:0] func;
  logic        store;
  logic        word;
  logic        upper;
  logic [63:0] old_word;
  logic [63:0] src;
  logic [63:0] new_word;
  logic [63:0] result;

  lw_amo_alu u_alu (
      .func    (func),
      .store   (store),
      .word    (word),
      .upper   (upper),
      .old_word(old_word),
      .src     (src),
      .new_word(new_word),
      .result  (result)
  );

  // Reference written from the RV64A definitions: the operation works on the addressed 32 or
  // 64 bits, and only those bits of the 8-byte word change.
  function automatic void alu_ref(input int f, input bit sc, input bit w, input bit up,
                                  input logic [63:0] mem, input logic [63:0] rs2,
                                  output logic [63:0] exp_word, output logic [63:0] exp_result);
    longint signed a, b, r;
    longint unsigned ua, ub;
    if (w) begin
      a  = up ? longint'(signed'(mem[63:32])) : longint'(signed'(mem[31:0]));
      b  = longint'(signed'(rs2[31:0]));
      ua = up ? {32'd0, mem[63:32]} : {32'd0, mem[31:0]};
      ub = {32'd0, rs2[31:0]};
    end else begin
      a  = signed'(mem);
      b  = signed'(rs2);
      ua = mem;
      ub = rs2;
    end
    if (sc) r = b;
    else begin
      case (f)
        F_SWAP: r = b;
        F_ADD:  r = a + b;
        F_XOR:  r = a ^ b;
        F_AND:  r = a & b;
        F_OR:   r = a | b;
        F_MIN:  r = (a < b) ? a : b;
        F_MAX:  r = (a > b) ? a : b;
        F_MINU: r = (ua < ub) ? a : b;
        default: r = (ua > ub) ? a : b;
      endcase
    end
    exp_result = a;
    if (!w) exp_word = r;
    else if (up) exp_word = {r[31:0], mem[31:0]};
    else exp_word = {mem[63:32], r[31:0]};
  endfunction

  function automatic logic [63:0] pick64();
    case ($urandom_range(7))
      0: return 64'h0;
      1: return 64'hFFFF_FFFF_FFFF_FFFF;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7FFF_FFFF_FFFF_FFFF;
      4: return {$urandom, 32'h8000_0000};
      5: return {$urandom, 32'h7FFF_FFFF};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  task automatic check_alu();
    logic [63:0] exp_word, exp_result;
    int seen[18];
    for (int i = 0; i < ALU_CASES; i++) begin
      func     = 4'($urandom_range(8));
      store    = ($urandom_range(9) == 0);
      word     = $urandom_range(1);
      upper    = $urandom_range(1);
      old_word = pick64();
      src      = pick64();
      #1;
      alu_ref(func, store, word, upper, old_word, src, exp_word, exp_result);
      if (!store) seen[func*2+word]++;
      if (new_word !== exp_word)
        fail($sformatf("func %0d sc %0d w %0d up %0d old %h src %h: word %h, expected %h", func,
                       store, word, upper, old_word, src, new_word, exp_word));
      if (result !== exp_result)
        fail($sformatf("func %0d w %0d up %0d old %h: result %h, expected %h", func, word, upper,
                       old_word, result, exp_result));
    end
    foreach (seen[k]) if (seen[k] < 100) fail($sformatf("function %0d size %0d seen %0d times", k / 2, k % 2, seen[k]));
    $display("tb_amo: %0d ALU cases checked", ALU_CASES);
  endtask

  // RESERVATIONS UNDER TEST
  logic              lr_valid;
  logic              lr_thread;
  logic [LINE_W-1:0] lr_line;
  logic              sc_valid;
  logic              sc_thread;
  logic [       3:0] ntf_valid;
  logic [4*LINE_W-1:0] ntf_line;
  logic [       7:0] ntf_thread_mask;
  logic              prb_busy_valid;
  logic [LINE_W-1:0] prb_busy_line;
  logic [       1:0] resv_valid;
  logic [2*LINE_W-1:0] resv_line;
  logic [       1:0] hold_valid;

  lw_amo_resv #(
      .LINE_W(LINE_W)
  ) u_resv (
      .clk            (clk),
      .rst_n          (rst_n),
      .lr_valid       (lr_valid),
      .lr_thread      (lr_thread),
      .lr_line        (lr_line),
      .sc_valid       (sc_valid),
      .sc_thread      (sc_thread),
      .ntf_valid      (ntf_valid),
      .ntf_line       (ntf_line),
      .ntf_thread_mask(ntf_thread_mask),
      .prb_busy_valid (prb_busy_valid),
      .prb_busy_line  (prb_busy_line),
      .resv_valid     (resv_valid),
      .resv_line      (resv_line),
      .hold_valid     (hold_valid)
  );

  // Reference state, stepped once per cycle from the same inputs.
  bit              m_resv[2];
  logic [LINE_W-1:0] m_line[2];
  bit              m_hold[2];
  int              m_left[2];

  function automatic bit model_clear(int t);
    for (int n = 0; n < 4; n++)
      if (ntf_valid[n] && ntf_thread_mask[2*n+t] && ntf_line[n*LINE_W+:LINE_W] == m_line[t]) return 1;
    return 0;
  endfunction

  function automatic void model_step();
    bit clear[2];
    for (int t = 0; t < 2; t++) clear[t] = model_clear(t);
    for (int t = 0; t < 2; t++) begin
      if (m_hold[t]) begin
        m_left[t]--;
        if (m_left[t] == 0) m_hold[t] = 0;
      end
      if (clear[t]) begin
        m_resv[t] = 0;
        m_hold[t] = 0;
      end
      if (lr_valid && lr_thread == t) begin
        if (!(prb_busy_valid && prb_busy_line == lr_line)) begin
          m_hold[t] = 1;
          m_left[t] = HOLD;
        end else if (!(m_hold[t] && m_resv[t] && m_line[t] == lr_line)) begin
          m_hold[t] = 0;
        end
        m_resv[t] = 1;
        m_line[t] = lr_line;
      end
      if (sc_valid && sc_thread == t) begin
        m_resv[t] = 0;
        m_hold[t] = 0;
      end
    end
  endfunction

  logic [LINE_W-1:0] lines[4];

  task automatic idle_inputs();
    lr_valid        <= 1'b0;
    sc_valid        <= 1'b0;
    ntf_valid       <= 4'b0;
    prb_busy_valid  <= 1'b0;
  endtask

  // The reservation is checked before the edge, with this cycle's inputs settled, because a
  // check that reads it in the cycle of a clear must already see the clear.
  task automatic step_check();
    #1;
    for (int t = 0; t < 2; t++) begin
      bit exp_resv;
      exp_resv = m_resv[t] && !model_clear(t);
      if (resv_valid[t] !== exp_resv) fail($sformatf("thread %0d reservation %0b, expected %0b", t, resv_valid[t], exp_resv));
      if (m_resv[t] && resv_line[t*LINE_W+:LINE_W] !== m_line[t]) fail($sformatf("thread %0d reservation line", t));
      if (hold_valid[t] !== (m_hold[t] && m_resv[t])) fail($sformatf("thread %0d hold %0b, expected %0b", t, hold_valid[t], m_hold[t]));
    end
    @(posedge clk);
    model_step();
    #1;
  endtask

  // Directed cases first: each clear source, the hold length, and no hold under a probe.
  task automatic check_resv_directed();
    // LR then the other thread's drain to the line
    lr_valid <= 1'b1; lr_thread <= 1'b0; lr_line <= lines[0];
    step_check();
    idle_inputs();
    step_check();
    if (!resv_valid[0] || !hold_valid[0]) fail("LR did not set reservation and hold");
    ntf_valid <= 4'b0100; ntf_line <= {4{lines[0]}}; ntf_thread_mask <= 8'b0001_0000;
    step_check();
    idle_inputs();
    step_check();
    if (resv_valid[0]) fail("drain of the other thread did not clear the reservation");

    // a clear of any source already shows in its own cycle
    for (int n = 0; n < 4; n++) begin
      lr_valid <= 1'b1; lr_thread <= 1'b1; lr_line <= lines[3];
      step_check();
      idle_inputs();
      step_check();
      ntf_valid <= 4'b0001 << n; ntf_line <= {4{lines[3]}}; ntf_thread_mask <= 8'b10 << (2 * n);
      #2;
      if (resv_valid[1]) fail($sformatf("reservation still valid in the cycle of a source %0d clear", n));
      step_check();
      idle_inputs();
      step_check();
    end

    // own-thread mask leaves it alone
    lr_valid <= 1'b1; lr_thread <= 1'b1; lr_line <= lines[1];
    step_check();
    idle_inputs();
    ntf_valid <= 4'b1000; ntf_line <= {4{lines[1]}}; ntf_thread_mask <= 8'b0100_0000;
    step_check();
    idle_inputs();
    step_check();
    if (!resv_valid[1]) fail("a write of the thread itself cleared its reservation");

    // hold lasts exactly HOLD cycles
    begin
      int cycles;
      lr_valid <= 1'b1; lr_thread <= 1'b1; lr_line <= lines[1];
      step_check();
      idle_inputs();
      cycles = 0;
      while (hold_valid[1]) begin
        step_check();
        cycles++;
        if (cycles > 2 * HOLD) break;
      end
      if (cycles != HOLD) fail($sformatf("hold lasted %0d cycles, expected %0d", cycles, HOLD));
      if (!resv_valid[1]) fail("reservation ended with the hold");
    end

    // no hold while a probe works on the line
    prb_busy_valid <= 1'b1; prb_busy_line <= lines[2];
    lr_valid <= 1'b1; lr_thread <= 1'b0; lr_line <= lines[2];
    step_check();
    idle_inputs();
    step_check();
    if (hold_valid[0]) fail("hold granted while a probe worked on the line");
    if (!resv_valid[0]) fail("reservation not set under a probe");

    // probe clears, SC clears
    ntf_valid <= 4'b0010; ntf_line <= {4{lines[2]}}; ntf_thread_mask <= 8'b0000_1100;
    step_check();
    idle_inputs();
    step_check();
    if (resv_valid[0]) fail("probe did not clear the reservation");
    sc_valid <= 1'b1; sc_thread <= 1'b1;
    step_check();
    idle_inputs();
    step_check();
    if (resv_valid[1]) fail("SC did not clear the reservation");
  endtask

  task automatic check_resv_random();
    for (int i = 0; i < 20000; i++) begin
      lr_valid        <= ($urandom_range(9) == 0);
      lr_thread       <= $urandom_range(1);
      lr_line         <= lines[$urandom_range(3)];
      sc_valid        <= ($urandom_range(19) == 0);
      sc_thread       <= $urandom_range(1);
      ntf_valid       <= ($urandom_range(3) == 0) ? 4'($urandom_range(15)) : 4'b0;
      ntf_line        <= {lines[$urandom_range(3)], lines[$urandom_range(3)], lines[$urandom_range(3)],
                          lines[$urandom_range(3)]};
      ntf_thread_mask <= 8'($urandom);
      prb_busy_valid  <= ($urandom_range(3) == 0);
      prb_busy_line   <= lines[$urandom_range(3)];
      step_check();
    end
    $display("tb_amo: 20000 reservation cycles checked");
  endtask

  initial begin
    for (int k = 0; k < 4; k++) lines[k] = {$urandom, 6'($urandom)};
    lines[3] = lines[0] ^ 38'h1;
    idle_inputs();
    ntf_line <= '0;
    ntf_thread_mask <= '0;
    lr_thread <= 1'b0;
    lr_line <= '0;
    sc_thread <= 1'b0;
    prb_busy_line <= '0;
    check_alu();
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < 2; t++) begin
      m_resv[t] = 0;
      m_hold[t] = 0;
      m_line[t] = '0;
      m_left[t] = 0;
    end
    check_resv_directed();
    check_resv_random();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_amo");
    $finish;
  end

endmodule
