module cm_sfe_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          rb_valid,
    input logic          rb_write,
    input logic          sfe_rb_hit,
    input logic [  31:0] sfe_rb_rdata,
    input logic [   3:0] sfe_cnd_blk_valid,
    input logic [   3:0] sfe_cnd_blk_last,
    input logic [   7:0] sfe_cnd_blk_slot,
    input logic [2047:0] sfe_cnd_blk_data,
    input logic [   3:0] cnd_sfe_blk_take,
    input logic [  15:0] sfe_cnd_quar,
    input logic          cnd_sfe_rel_valid,
    input logic [   1:0] cnd_sfe_rel_src,
    input logic [   1:0] cnd_sfe_rel_slot,
    input logic [   7:0] sfe_src_state,
    input logic          sfe_health_event
);

  // SLOT TRACKING
  // live: block 0 handed over, digest not yet released
  // open: block 0 handed over, block 1 not yet
  logic [15:0] live_q;
  logic [15:0] open_q;
  logic [15:0] release_vec;
  logic [15:0] take0_vec;
  logic [15:0] take1_vec;
  logic [ 3:0] offer0_reuse;
  logic [ 3:0] offer1_stray;

  always_comb begin
    release_vec = '0;
    take0_vec = '0;
    take1_vec = '0;
    offer0_reuse = '0;
    offer1_stray = '0;
    if (cnd_sfe_rel_valid) release_vec[4*cnd_sfe_rel_src+cnd_sfe_rel_slot] = 1'b1;
    for (int s = 0; s < 4; s++) begin
      automatic int index = 4 * s + sfe_cnd_blk_slot[2*s+:2];
      if (cnd_sfe_blk_take[s] && !sfe_cnd_blk_last[s]) take0_vec[index] = 1'b1;
      if (cnd_sfe_blk_take[s] && sfe_cnd_blk_last[s]) take1_vec[index] = 1'b1;
      if (sfe_cnd_blk_valid[s] && !sfe_cnd_blk_last[s] && live_q[index]) offer0_reuse[s] = 1'b1;
      if (sfe_cnd_blk_valid[s] && sfe_cnd_blk_last[s] && !open_q[index]) offer1_stray[s] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      open_q <= '0;
    end else begin
      live_q <= (live_q & ~release_vec) | take0_vec;
      open_q <= (open_q & ~take1_vec) | take0_vec;
    end
  end

  // HANDSHAKE
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cnd_sfe_blk_take));
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (cnd_sfe_blk_take & ~sfe_cnd_blk_valid) == 4'd0);
  a_release_live :
  assert property (@(posedge clk) disable iff (!rst_n) (release_vec & ~live_q) == 16'd0);
  a_release_closed :
  assert property (@(posedge clk) disable iff (!rst_n) (release_vec & open_q) == 16'd0);

  // SLOTS AND QUARANTINE
  a_no_slot_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) offer0_reuse == 4'd0);
  a_block1_after_block0 :
  assert property (@(posedge clk) disable iff (!rst_n) offer1_stray == 4'd0);
  a_quar_only_live :
  assert property (@(posedge clk) disable iff (!rst_n) (sfe_cnd_quar & ~live_q) == 16'd0);

  // A quarantine flag falls only with the release of its slot.
  a_quar_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      sfe_cnd_quar
  ) & ~sfe_cnd_quar & ~$past(
      release_vec
  )) == 16'd0);

  // Block 1 is never withdrawn and holds still until taken.
  for (genvar s = 0; s < 4; s++) begin : g_src
    a_block1_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sfe_cnd_blk_valid[s] && sfe_cnd_blk_last[s] && !cnd_sfe_blk_take[s] |=>
        sfe_cnd_blk_valid[s] && sfe_cnd_blk_last[s] &&
        $stable(
        sfe_cnd_blk_slot[2*s+:2]
    ) && $stable(
        sfe_cnd_blk_data[512*s+:512]
    ));
  end

  // STATUS AND REGISTER BUS
  a_event :
  assert property (@(posedge clk) disable iff (!rst_n) sfe_health_event == (sfe_src_state != $past(
      sfe_src_state
  )));
  a_hit_after_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sfe_rb_hit |-> $past(rb_valid));
  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (!sfe_rb_hit || $past(
      rb_write
  )) |-> sfe_rb_rdata == 32'd0);

endmodule

bind cm_sfe cm_sfe_chk u_sfe_chk (.*);
