// MSHR file bench at the formal size, where the source field is wider than the MSHR index.
module tb_mshr_small;
  tb_mshr #(
      .MSHRS  (4),
      .TARGETS(2),
      .NAME   ("tb_mshr_small")
  ) u_bench ();
endmodule
