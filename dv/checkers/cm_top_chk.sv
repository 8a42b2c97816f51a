// Port-level protocol assertions for cm_top.
module cm_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rx_valid,
    input logic         rx_ready,
    input logic         rx_sop,
    input logic         rx_eop,
    input logic [127:0] rx_data,
    input logic [  5:0] rx_func,
    input logic         rx_np_ok,
    input logic         tx_valid,
    input logic         tx_ready,
    input logic         tx_sop,
    input logic         tx_eop,
    input logic [127:0] tx_data,
    input logic [  7:0] cred_ph_limit,
    input logic [ 11:0] cred_pd_limit,
    input logic [  7:0] cred_nph_limit,
    input logic [ 11:0] cred_npd_limit,
    input logic [  7:0] cred_cplh_limit,
    input logic [ 11:0] cred_cpld_limit,
    input logic         cred_ph_inf,
    input logic         cred_pd_inf,
    input logic         cred_nph_inf,
    input logic         cred_npd_inf,
    input logic         cred_cplh_inf,
    input logic         cred_cpld_inf,
    input logic [ 32:0] flr_done,
    input logic         err_valid,
    input logic         err_ready,
    input logic [  5:0] err_func,
    input logic [  2:0] err_type,
    input logic         err_hdr_valid,
    input logic         err_overflow,
    input logic [127:0] err_hdr,
    input logic [ 32:0] bus_master_en,
    input logic [ 32:0] ats_en_q,
    input logic [ 32:0] ctl_flr_busy,
    input logic         dma_txa_valid,
    input logic         txa_dma_ready,
    input logic         dma_txa_sop,
    input logic [127:0] dma_txa_data,
    input logic         msix_txa_valid,
    input logic         txa_msix_ready,
    input logic         msix_txa_sop,
    input logic [127:0] msix_txa_data,
    input logic         rxd_hrt_valid,
    input logic         hrt_rxd_ready,
    input logic [ 15:0] rxd_hrt_rid,
    input logic [  9:0] rxd_hrt_tag
);

  `include "cm_tlp.vh"

  // TX PACKET STATE
  logic        tx_in_tlp;
  logic [ 7:0] used_ph;
  logic [11:0] used_pd;
  logic [ 7:0] used_nph;
  logic [11:0] used_npd;
  logic [ 7:0] used_cplh;
  logic [11:0] used_cpld;

  wire  [ 2:0] tx_fmt = tx_data[31:29];
  wire  [ 4:0] tx_type = tx_data[28:24];
  wire  [10:0] tx_len = (tx_data[9:0] == 10'd0) ? 11'd1024 : {1'b0, tx_data[9:0]};
  wire  [11:0] tx_data_credits = tx_fmt[1] ? 12'((tx_len + 11'd3) >> 2) : 12'd0;
  wire         tx_is_cpl = tx_type == 5'b01010;
  wire         tx_is_msg = tx_type[4:3] == 2'b10;
  wire         tx_is_posted = !tx_is_cpl && (tx_fmt[1] || tx_is_msg);
  wire         tx_is_np = !tx_is_cpl && !tx_is_posted;
  wire         tx_start = tx_valid && tx_sop && !tx_in_tlp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_in_tlp <= 1'b0;
      used_ph   <= '0;
      used_pd   <= '0;
      used_nph  <= '0;
      used_npd  <= '0;
      used_cplh <= '0;
      used_cpld <= '0;
    end else if (tx_valid && tx_ready) begin
      if (tx_sop) begin
        if (tx_is_cpl) begin
          used_cplh <= used_cplh + 8'd1;
          used_cpld <= used_cpld + tx_data_credits;
        end else if (tx_is_posted) begin
          used_ph <= used_ph + 8'd1;
          used_pd <= used_pd + tx_data_credits;
        end else begin
          used_nph <= used_nph + 8'd1;
        end
      end
      tx_in_tlp <= !tx_eop;
    end
  end

  // Header limits wrap at 256 and data limits at 4,096
  function automatic logic fits_h(input logic [7:0] limit, input logic [7:0] used,
                                  input logic infinite);
    logic [7:0] room;
    room = limit - (used + 8'd1);
    return infinite || room <= 8'd128;
  endfunction

  function automatic logic fits_d(input logic [11:0] limit, input logic [11:0] used,
                                  input logic [11:0] need, input logic infinite);
    logic [11:0] room;
    room = limit - (used + need);
    return infinite || need == 12'd0 || room <= 12'd2048;
  endfunction

  // RESET
  // Random initial state can hold an internal reset low from time zero with no
  // edge, so flops only clear on the first clock. Checks start after that edge.
  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  a_reset_rx_ready :
  assert property (@(posedge clk) clocked && !rst_n |-> !rx_ready);

  a_reset_rx_np_ok :
  assert property (@(posedge clk) clocked && !rst_n |-> !rx_np_ok);

  a_reset_tx_valid :
  assert property (@(posedge clk) clocked && !rst_n |-> !tx_valid);

  a_reset_err_valid :
  assert property (@(posedge clk) clocked && !rst_n |-> !err_valid);

  a_reset_flr_done :
  assert property (@(posedge clk) clocked && !rst_n |-> flr_done == '0);

  // HANDSHAKES
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=>
                   rx_valid && $stable(
      rx_sop
  ) && $stable(
      rx_eop
  ) && $stable(
      rx_data
  ) && $stable(
      rx_func
  ));

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=>
                   tx_valid && $stable(
      tx_sop
  ) && $stable(
      tx_eop
  ) && $stable(
      tx_data
  ));

  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready |=>
                   err_valid && $stable(
      err_func
  ) && $stable(
      err_type
  ) && $stable(
      err_hdr_valid
  ) && $stable(
      err_overflow
  ) && $stable(
      err_hdr
  ));

  a_err_flags :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |->
                   !(err_hdr_valid && err_overflow) && err_type <= 3'd6);

  // TX PACKETS
  a_tx_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) tx_in_tlp |-> tx_valid && !tx_sop);

  a_tx_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_in_tlp |-> tx_sop);

  // CREDITS
  a_credit_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) tx_start && tx_is_cpl |-> fits_h(
      cred_cplh_limit, used_cplh, cred_cplh_inf
  ) && fits_d(
      cred_cpld_limit, used_cpld, tx_data_credits, cred_cpld_inf
  ));

  a_credit_posted :
  assert property (@(posedge clk) disable iff (!rst_n) tx_start && tx_is_posted |-> fits_h(
      cred_ph_limit, used_ph, cred_ph_inf
  ) && fits_d(
      cred_pd_limit, used_pd, tx_data_credits, cred_pd_inf
  ));

  a_credit_np :
  assert property (@(posedge clk) disable iff (!rst_n) tx_start && tx_is_np |-> fits_h(
      cred_nph_limit, used_nph, cred_nph_inf
  ));

  // WRITES THAT MAY NO LONGER GO
  // A first beat taken by the TX arbiter needs bus mastering on and no FLR
  // of its function two cycles before for the ring engine, which registers
  // both, and one cycle before for MSI-X. A translated ring write also needs
  // the registered ATS enable in the cycle before.
  wire [5:0] dma_func = dma_txa_data[CM_PD_FUNC_LO+:6];
  wire [5:0] msix_func = msix_txa_data[CM_PD_FUNC_LO+:6];
  wire dma_first = dma_txa_valid && txa_dma_ready && dma_txa_sop;
  wire msix_first = msix_txa_valid && txa_msix_ready && msix_txa_sop;
  logic [32:0] ats_q;
  logic [32:0] master_q;
  logic [32:0] master_qq;
  logic [32:0] flr_busy_q;
  logic [32:0] flr_busy_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ats_q       <= '0;
      master_q    <= '0;
      master_qq   <= '0;
      flr_busy_q  <= '0;
      flr_busy_qq <= '0;
    end else begin
      ats_q       <= ats_en_q;
      master_q    <= bus_master_en;
      master_qq   <= master_q;
      flr_busy_q  <= ctl_flr_busy;
      flr_busy_qq <= flr_busy_q;
    end
  end

  a_translated_ats_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_first && dma_txa_data[CM_PD_AT_LO+:2] == CM_AT_TRANSLATED |-> ats_q[dma_func])
  else $error("cm_top: translated write of VF %0d after ATS off", $sampled(dma_func));

  a_dma_master_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_first |-> master_qq[dma_func] && !flr_busy_qq[dma_func])
  else $error("cm_top: ring write of VF %0d after a stop", $sampled(dma_func));

  a_msix_master_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      msix_first |-> master_q[msix_func] && !flr_busy_q[msix_func])
  else $error("cm_top: message of function %0d after a stop", $sampled(msix_func));

  // READ BOUND
  // A window read is timed from its header beat on RX to the first beat of
  // its completion on TX, counting only cycles with tx_ready high. The bound
  // holds while both completion limits keep a margin of 8 headers and 32
  // data credits over what the block had consumed 64 cycles earlier. A read
  // that sees a cycle without that margin is excused and only counted.
  localparam int READ_BOUND = 2000;
  localparam int CREDIT_LAG = 64;
  localparam logic [7:0] MARGIN_H = 8'd8;
  localparam logic [11:0] MARGIN_D = 12'd32;

  typedef logic [25:0] read_id_t;  // {requester ID, tag}

  typedef struct {
    read_id_t id;
    longint   arrival;
    longint   ready_seen;  // cycles with tx_ready high up to arrival
  } read_t;

  wire rx_beat = rx_valid && rx_ready;
  wire [2:0] rx_fmt = rx_data[31:29];
  wire rx_is_mrd = rx_fmt[2:1] == 2'b00 && rx_data[28:24] == 5'b00000;
  wire handed = rxd_hrt_valid && hrt_rxd_ready;
  wire tx_cpl_first = tx_valid && tx_ready && tx_sop && !tx_in_tlp && tx_is_cpl;
  wire read_id_t rx_id = {rx_data[63:48], rx_data[23], rx_data[19], rx_data[47:40]};
  wire read_id_t tx_id = {tx_data[95:80], tx_data[23], tx_data[19], tx_data[79:72]};
  wire read_id_t hrt_id = {rxd_hrt_rid, rxd_hrt_tag};

  logic rx_prefixed;  // the header beat follows a prefix beat
  longint cycle_q;
  longint ready_q;
  longint short_q;  // last cycle without the credit margin
  logic [7:0] cplh_used_hist[CREDIT_LAG];
  logic [11:0] cpld_used_hist[CREDIT_LAG];
  int hist_q;
  read_t mem_reads[read_id_t];  // memory reads seen on RX and not yet answered
  read_t held_reads[$];  // window reads handed to the tracker
  longint wait_worst_q;
  logic unknown_q;

  // Figures printed at the end
  int reads_timed = 0;
  int reads_excused = 0;
  longint read_wait_max = 0;

  wire rx_head = rx_beat && (rx_sop ? rx_fmt != CM_FMT_PREFIX : rx_prefixed);
  wire [7:0] cplh_margin = cred_cplh_limit - cplh_used_hist[hist_q];
  wire [11:0] cpld_margin = cred_cpld_limit - cpld_used_hist[hist_q];
  wire         margin_ok = (cred_cplh_inf || cplh_margin >= MARGIN_H) &&
                           (cred_cpld_inf || cpld_margin >= MARGIN_D);

  always_ff @(posedge clk or negedge rst_n) begin
    longint ready_seen;
    longint short_now;
    longint worst;
    longint waited;
    int     k;
    if (!rst_n) begin
      rx_prefixed  <= 1'b0;
      cycle_q      <= 0;
      ready_q      <= 0;
      short_q      <= -1;
      hist_q       <= 0;
      wait_worst_q <= 0;
      unknown_q    <= 1'b0;
      for (int i = 0; i < CREDIT_LAG; i++) begin
        cplh_used_hist[i] <= '0;
        cpld_used_hist[i] <= '0;
      end
      mem_reads.delete();
      held_reads.delete();
    end else begin
      ready_seen = ready_q + longint'(tx_ready);
      short_now  = margin_ok ? short_q : cycle_q;
      worst      = 0;
      cycle_q <= cycle_q + 1;
      ready_q <= ready_seen;
      short_q <= short_now;
      cplh_used_hist[hist_q] <= used_cplh;
      cpld_used_hist[hist_q] <= used_cpld;
      hist_q <= (hist_q + 1) % CREDIT_LAG;

      // First beat of a completion ends its read
      if (tx_cpl_first) begin
        k = -1;
        foreach (held_reads[i]) if (k < 0 && held_reads[i].id == tx_id) k = i;
        if (k >= 0) begin
          waited = ready_seen - held_reads[k].ready_seen;
          if (short_now >= held_reads[k].arrival) reads_excused <= reads_excused + 1;
          else begin
            reads_timed <= reads_timed + 1;
            if (waited > read_wait_max) read_wait_max <= waited;
            worst = waited;
          end
          held_reads.delete(k);
        end
        if (mem_reads.exists(tx_id)) mem_reads.delete(tx_id);
      end

      // Header beats on RX, and the window reads among them
      if (rx_beat) rx_prefixed <= rx_sop && rx_fmt == CM_FMT_PREFIX;
      if (rx_head && rx_is_mrd) mem_reads[rx_id] = '{rx_id, cycle_q, ready_seen};
      unknown_q <= handed && !mem_reads.exists(hrt_id);
      if (handed && mem_reads.exists(hrt_id)) begin
        held_reads.push_back(mem_reads[hrt_id]);
        mem_reads.delete(hrt_id);
      end

      foreach (held_reads[i]) begin
        if (short_now < held_reads[i].arrival && ready_seen - held_reads[i].ready_seen > worst)
          worst = ready_seen - held_reads[i].ready_seen;
      end
      wait_worst_q <= worst;
    end
  end

  a_hrt_read_seen :
  assert property (@(posedge clk) disable iff (!rst_n) !unknown_q)
  else $error("cm_top: window read handed to the tracker without its header on RX");

  a_hrt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_worst_q <= READ_BOUND)
  else
    $error(
        "cm_top: a window read has waited %0d cycles with tx_ready high for its completion",
        $sampled(
            wait_worst_q
        )
    );

  final
    $display(
        "cm_top_chk: %0d window reads timed, longest %0d cycles with tx_ready high (bound %0d), %0d excused by the credit margin",
        reads_timed,
        read_wait_max,
        READ_BOUND,
        reads_excused
    );

endmodule

bind cm_top cm_top_chk u_cm_top_chk (.*);
