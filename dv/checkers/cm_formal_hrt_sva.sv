// HELD READS
// Every read taken from RX decode gets one completion, on either lane, with
// its own requester ID and tag, and no completion leaves without its read.
// Its first beat is taken by the TX arbiter within the read bound of its
// arrival.
module cm_formal_hrt_sva #(
    parameter READ_BOUND = 2000
) (
    input logic         clk,
    input logic         rst_n,
    input logic         rxd_hrt_valid,
    input logic         hrt_rxd_ready,
    input logic [ 15:0] rxd_hrt_rid,
    input logic [  9:0] rxd_hrt_tag,
    input logic [ 11:0] rxd_hrt_arrival,
    input logic [ 11:0] rxd_time,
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

  // Arrival cycles of the reads not yet completed, oldest first per ID
  longint   cycle;
  longint   open_reads   [read_id_t] [$];
  read_id_t main_id;
  read_id_t exp_id;
  logic     main_first;
  logic     exp_first;
  logic     main_stray;
  logic     exp_stray;
  longint   oldest;

  assign main_id    = {hrt_txa_data[RID_LO+:16], hrt_txa_data[TAG_LO+:10]};
  assign exp_id     = {hrt_txa_exp_data[RID_LO+:16], hrt_txa_exp_data[TAG_LO+:10]};
  assign main_first = hrt_txa_valid && txa_hrt_ready && hrt_txa_sop;
  assign exp_first  = hrt_txa_exp_valid && txa_hrt_exp_ready && hrt_txa_exp_sop;

  always_ff @(posedge clk or negedge rst_n) begin
    longint low;
    if (!rst_n) begin
      open_reads.delete();
      cycle      <= 0;
      main_stray <= 1'b0;
      exp_stray  <= 1'b0;
      oldest     <= 0;
    end else begin
      cycle <= cycle + 1;
      main_stray <= main_first && (!open_reads.exists(main_id) || open_reads[main_id].size() == 0);
      exp_stray <= exp_first && (!open_reads.exists(exp_id) || open_reads[exp_id].size() == 0 ||
                                 (main_first && main_id == exp_id && open_reads[exp_id].size() < 2));
      if (main_first && open_reads.exists(main_id) && open_reads[main_id].size() != 0) begin
        void'(open_reads[main_id].pop_front());
        if (open_reads[main_id].size() == 0) open_reads.delete(main_id);
      end
      if (exp_first && open_reads.exists(exp_id) && open_reads[exp_id].size() != 0) begin
        void'(open_reads[exp_id].pop_front());
        if (open_reads[exp_id].size() == 0) open_reads.delete(exp_id);
      end
      if (rxd_hrt_valid && hrt_rxd_ready) begin
        open_reads[{rxd_hrt_rid, rxd_hrt_tag}].push_back(
            cycle - longint'(12'(rxd_time - rxd_hrt_arrival)));
      end
      low = cycle;
      foreach (open_reads[id]) begin
        if (open_reads[id][0] < low) begin
          low = open_reads[id][0];
        end
      end
      oldest <= low;
    end
  end

  a_hrt_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) !main_stray && !exp_stray)
  else $error("cm_hrt: completion sent for a read that is not held (%h %h)", main_id, exp_id);

  a_hrt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cycle - oldest <= READ_BOUND)
  else $error("cm_hrt: a read has waited %0d cycles for its completion", $sampled(cycle - oldest));

endmodule

bind cm_hrt cm_formal_hrt_sva u_cm_formal_hrt_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rxd_hrt_valid(rxd_hrt_valid),
    .hrt_rxd_ready(hrt_rxd_ready),
    .rxd_hrt_rid(rxd_hrt_rid),
    .rxd_hrt_tag(rxd_hrt_tag),
    .rxd_hrt_arrival(rxd_hrt_arrival),
    .rxd_time(rxd_time),
    .hrt_txa_valid(hrt_txa_valid),
    .txa_hrt_ready(txa_hrt_ready),
    .hrt_txa_sop(hrt_txa_sop),
    .hrt_txa_data(hrt_txa_data),
    .hrt_txa_exp_valid(hrt_txa_exp_valid),
    .txa_hrt_exp_ready(txa_hrt_exp_ready),
    .hrt_txa_exp_sop(hrt_txa_exp_sop),
    .hrt_txa_exp_data(hrt_txa_exp_data)
);
