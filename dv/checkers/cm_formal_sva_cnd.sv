// BLOCK 0 PER SOURCE
// A source has at most one block 0 in a context, and none while its
// midstate waits for block 1.
module cm_formal_cnd_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] busy0,
    input logic [3:0] busy1,
    input logic [3:0] mid_held
);

  a_cnd_block0_once :
  assert property (@(posedge clk) disable iff (!rst_n) (busy0 & busy1) == 4'b0000)
  else $error("cm_cnd: block 0 of sources %b in both contexts", busy0 & busy1);

  a_cnd_block0_mid_free :
  assert property (@(posedge clk) disable iff (!rst_n) ((busy0 | busy1) & mid_held) == 4'b0000)
  else $error("cm_cnd: block 0 of sources %b in a context over a held midstate",
                (busy0 | busy1) & mid_held);

endmodule

bind cm_cnd cm_formal_cnd_sva u_cm_formal_cnd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .busy0(ctx_b0_busy[0]),
    .busy1(ctx_b0_busy[1]),
    .mid_held(u_pick.mid_valid_q)
);
