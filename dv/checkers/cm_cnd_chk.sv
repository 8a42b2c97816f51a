// Assertions for the conditioner's handshakes, takes and known-answer gate.
module cm_cnd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] cnd_sfe_blk_take,
    input logic [  3:0] sfe_cnd_blk_valid,
    input logic [  3:0] sfe_cnd_blk_last,
    input logic [  3:0] mid_valid,
    input logic         cnd_pool_valid,
    input logic         pool_cnd_ready,
    input logic [255:0] cnd_pool_digest,
    input logic [  1:0] cnd_pool_src,
    input logic         kat_pass,
    input logic         enabled,
    input logic         cnd_kat_ok
);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_pool_valid && !pool_cnd_ready |=> cnd_pool_valid)
  else $error("cm_cnd dropped a digest offer before the pool took it");

  a_digest_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_pool_valid && !pool_cnd_ready |=> $stable(
      cnd_pool_digest
  ) && $stable(
      cnd_pool_src
  ))
  else $error("cm_cnd changed an offered digest");

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cnd_sfe_blk_take))
  else $error("cm_cnd took blocks from two sources at once");

  a_take_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cnd_sfe_blk_take & ~sfe_cnd_blk_valid) == 4'b0000)
  else $error("cm_cnd took an empty block buffer");

  a_block1_midstate :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cnd_sfe_blk_take & sfe_cnd_blk_last & ~mid_valid) == 4'b0000)
  else $error("cm_cnd took a block 1 without its midstate");

  a_digest_after_kat :
  assert property (@(posedge clk) disable iff (!rst_n) cnd_pool_valid |-> kat_pass)
  else $error("cm_cnd offered a digest without a passed known-answer test");

  a_take_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (cnd_sfe_blk_take != 4'b0000) |-> enabled)
  else $error("cm_cnd took a block while disabled");

  a_offer_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) cnd_pool_valid |-> cnd_kat_ok)
  else $error("cm_cnd offered a digest with the delivering flag low");

endmodule

bind cm_cnd cm_cnd_chk u_cm_cnd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cnd_sfe_blk_take (cnd_sfe_blk_take),
    .sfe_cnd_blk_valid(sfe_cnd_blk_valid),
    .sfe_cnd_blk_last (sfe_cnd_blk_last),
    .mid_valid        (u_pick.mid_valid_q),
    .cnd_pool_valid   (cnd_pool_valid),
    .pool_cnd_ready   (pool_cnd_ready),
    .cnd_pool_digest  (cnd_pool_digest),
    .cnd_pool_src     (cnd_pool_src),
    .kat_pass         (kat_pass_q),
    .enabled          (enabled),
    .cnd_kat_ok       (cnd_kat_ok)
);
