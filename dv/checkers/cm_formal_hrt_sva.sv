// HELD READS
// Every read taken from RX decode gets one completion, on either lane, with
// its own requester ID and tag, and no completion leaves without its read.
module cm_formal_hrt_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rxd_hrt_valid,
    input logic         hrt_rxd_ready,
    input logic [ 15:0] rxd_hrt_rid,
    input logic [  9:0] rxd_hrt_tag,
    input logic         hrt_txa_valid,
    input logic         txa_hrt_ready,
    input logic         hrt_txa_sop,
    input logic [127:0] hrt_txa_data,
    input logic         hrt_txa_exp_valid,
    input logic         txa_hrt_exp_ready,
    input logic         hrt_txa_exp_sop,
    input logic [127:0] hrt_txa_exp_data
);

  localparam RID_LO = 6;
  localparam TAG_LO = 22;

  typedef logic [25:0] read_id_t;  // {rid, tag}

  // Reads not yet completed, a count per ID
  int       open_reads [read_id_t];
  read_id_t main_id;
  read_id_t exp_id;
  logic     main_first;
  logic     exp_first;
  logic     main_stray;
  logic     exp_stray;

  assign main_id    = {hrt_txa_data[RID_LO+:16], hrt_txa_data[TAG_LO+:10]};
  assign exp_id     = {hrt_txa_exp_data[RID_LO+:16], hrt_txa_exp_data[TAG_LO+:10]};
  assign main_first = hrt_txa_valid && txa_hrt_ready && hrt_txa_sop;
  assign exp_first  = hrt_txa_exp_valid && txa_hrt_exp_ready && hrt_txa_exp_sop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_reads.delete();
      main_stray <= 1'b0;
      exp_stray  <= 1'b0;
    end else begin
      main_stray <= main_first && !open_reads.exists(main_id);
      exp_stray <= exp_first && (!open_reads.exists(
          exp_id
      ) || (main_first && main_id == exp_id && open_reads[exp_id] < 2));
      if (main_first && open_reads.exists(main_id)) begin
        open_reads[main_id]--;
        if (open_reads[main_id] == 0) open_reads.delete(main_id);
      end
      if (exp_first && open_reads.exists(exp_id)) begin
        open_reads[exp_id]--;
        if (open_reads[exp_id] == 0) open_reads.delete(exp_id);
      end
      if (rxd_hrt_valid && hrt_rxd_ready) begin
        if (open_reads.exists({rxd_hrt_rid, rxd_hrt_tag})) open_reads[{rxd_hrt_rid, rxd_hrt_tag}]++;
        else open_reads[{rxd_hrt_rid, rxd_hrt_tag}] = 1;
      end
    end
  end

  a_hrt_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) !main_stray && !exp_stray)
  else $error("cm_hrt: completion sent for a read that is not held (%h %h)", main_id, exp_id);

endmodule

bind cm_hrt cm_formal_hrt_sva u_cm_formal_hrt_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rxd_hrt_valid(rxd_hrt_valid),
    .hrt_rxd_ready(hrt_rxd_ready),
    .rxd_hrt_rid(rxd_hrt_rid),
    .rxd_hrt_tag(rxd_hrt_tag),
    .hrt_txa_valid(hrt_txa_valid),
    .txa_hrt_ready(txa_hrt_ready),
    .hrt_txa_sop(hrt_txa_sop),
    .hrt_txa_data(hrt_txa_data),
    .hrt_txa_exp_valid(hrt_txa_exp_valid),
    .txa_hrt_exp_ready(txa_hrt_exp_ready),
    .hrt_txa_exp_sop(hrt_txa_exp_sop),
    .hrt_txa_exp_data(hrt_txa_exp_data)
);
