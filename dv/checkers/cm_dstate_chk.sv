// Assertions for the state store of the CTR_DRBG engine.
//
// Benches inject errors by depositing flipped bits into the macro models at
// <cm_dstate instance>.g_ram[r].u_ram.g_macro_64x256.u_macro.mem[row]. Word w
// of a row (V in words 0 and 1, the key in words 2 to 5) is in RAM w / 3 at
// bits 72 * (w % 3) and up: data in the low 64 bits, then seven Hamming
// check bits and the overall parity bit.
module cm_dstate_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dseq_dstate_rd_valid,
    input logic       dstate_dseq_rd_ready,
    input logic [5:0] dseq_dstate_rd_row,
    input logic       dstate_dseq_rd_valid,
    input logic       dstate_dseq_rd_double,
    input logic       dseq_dstate_wr_valid,
    input logic [5:0] dseq_dstate_wr_row,
    input logic       dstate_init_done,
    input logic       dstate_stat_single,
    input logic       dstate_stat_double
);

  localparam int NINST = 34;

  wire read_take = dseq_dstate_rd_valid && dstate_dseq_rd_ready;

  // READS
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> ##2 dstate_dseq_rd_valid)
  else $error("state read taken without data two cycles later");

  a_read_data_asked :
  assert property (@(posedge clk) disable iff (!rst_n) dstate_dseq_rd_valid |-> $past(read_take, 2))
  else $error("state read data with no read taken two cycles earlier");

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_dstate_rd_valid && !dstate_dseq_rd_ready |=> dseq_dstate_rd_valid && $stable(
      dseq_dstate_rd_row
  ))
  else $error("state read request dropped or changed while waiting");

  a_read_row :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> dseq_dstate_rd_row < NINST)
  else $error("state read of row %0d", dseq_dstate_rd_row);

  // WRITES
  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) dseq_dstate_wr_valid |-> !read_take)
  else $error("state read taken in the cycle of a write");

  a_write_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_dstate_wr_valid |-> dseq_dstate_wr_row < NINST)
  else $error("state write of row %0d", dseq_dstate_wr_row);

  // ZEROING
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) dstate_init_done |=> dstate_init_done)
  else $error("dstate_init_done fell");

  a_no_read_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) dstate_dseq_rd_ready |-> dstate_init_done)
  else $error("state read ready before the rows were zeroed");

  // ERROR COUNTS
  a_double_stat :
  assert property (@(posedge clk) disable iff (!rst_n)
      dstate_stat_double == (dstate_dseq_rd_valid && dstate_dseq_rd_double))
  else $error("double-error count pulse disagrees with the read data");

  a_single_stat :
  assert property (@(posedge clk) disable iff (!rst_n)
      dstate_stat_single |-> dstate_dseq_rd_valid && !dstate_dseq_rd_double)
  else $error("single-error count pulse outside a clean read");

endmodule

bind cm_dstate cm_dstate_chk u_cm_dstate_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dseq_dstate_rd_valid (dseq_dstate_rd_valid),
    .dstate_dseq_rd_ready (dstate_dseq_rd_ready),
    .dseq_dstate_rd_row   (dseq_dstate_rd_row),
    .dstate_dseq_rd_valid (dstate_dseq_rd_valid),
    .dstate_dseq_rd_double(dstate_dseq_rd_double),
    .dseq_dstate_wr_valid (dseq_dstate_wr_valid),
    .dseq_dstate_wr_row   (dseq_dstate_wr_row),
    .dstate_init_done     (dstate_init_done),
    .dstate_stat_single   (dstate_stat_single),
    .dstate_stat_double   (dstate_stat_double)
);
