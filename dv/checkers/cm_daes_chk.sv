// Assertions for the AES pipeline's fixed latency and meta word.
module cm_daes_chk #(
    parameter META_W = 160
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dseq_daes_valid,
    input logic [META_W-1:0] dseq_daes_meta,
    input logic              daes_dseq_valid,
    input logic [META_W-1:0] daes_dseq_meta
);

  `include "cm_drbg_defs.vh"

  localparam LAT = CM_DRBG_AES_LAT;

  a_valid_out :
  assert property (@(posedge clk) disable iff (!rst_n) dseq_daes_valid |-> ##LAT daes_dseq_valid)
  else $error("cm_daes lost a block");

  a_valid_from_in :
  assert property (@(posedge clk) disable iff (!rst_n) daes_dseq_valid |-> $past(
      dseq_daes_valid, LAT
  ))
  else $error("cm_daes gave a block %0d cycles after no input", LAT);

  a_meta_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid |-> ##LAT daes_dseq_meta == $past(
      dseq_daes_meta, LAT
  ))
  else $error("cm_daes changed the meta word of a block");

endmodule

bind cm_daes cm_daes_chk #(
    .META_W(META_W)
) u_cm_daes_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dseq_daes_valid(dseq_daes_valid),
    .dseq_daes_meta (dseq_daes_meta),
    .daes_dseq_valid(daes_dseq_valid),
    .daes_dseq_meta (daes_dseq_meta)
);
