module prove_txa_order (
    input wire         clk,
    input wire         rst_n,
    input wire [  7:0] cred_ph_limit,
    input wire [ 11:0] cred_pd_limit,
    input wire [  7:0] cred_nph_limit,
    input wire [ 11:0] cred_npd_limit,
    input wire [  7:0] cred_cplh_limit,
    input wire [ 11:0] cred_cpld_limit,
    input wire [  5:0] cred_inf,
    input wire         tx_ready,
    input wire [  6:0] in_valid,         // rxd, hrt, hrt_exp, dma, msix, atc_inv, atc_req
    input wire [  6:0] in_sop,
    input wire [  6:0] in_eop,
    input wire [895:0] in_data,
    input wire [527:0] ctl_rid,
    input wire [ 32:0] bus_master_en,
    input wire [ 32:0] ats_en,
    input wire [ 32:0] ctl_flr_busy,
    input wire         mark              // follow the register completion starting in this cycle
);

  localparam INPUTS = 7;
  localparam RXD = 0;
  localparam PST = 3;
  localparam [6:0] WITHDRAW = 7'b0011000;
  localparam CD_EXPIRED = 65;  // completion descriptor bit

  wire [  6:0] in_ready;
  wire         tx_valid;
  wire         tx_sop;
  wire         tx_eop;
  wire [127:0] tx_data;
  wire [ 32:0] txa_ctl_pending;

  cm_txa dut (
      .clk(clk),
      .rst_n(rst_n),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_sop(tx_sop),
      .tx_eop(tx_eop),
      .tx_data(tx_data),
      .cred_ph_limit(cred_ph_limit),
      .cred_pd_limit(cred_pd_limit),
      .cred_nph_limit(cred_nph_limit),
      .cred_npd_limit(cred_npd_limit),
      .cred_cplh_limit(cred_cplh_limit),
      .cred_cpld_limit(cred_cpld_limit),
      .cred_ph_inf(cred_inf[0]),
      .cred_pd_inf(cred_inf[1]),
      .cred_nph_inf(cred_inf[2]),
      .cred_npd_inf(cred_inf[3]),
      .cred_cplh_inf(cred_inf[4]),
      .cred_cpld_inf(cred_inf[5]),
      .rxd_txa_valid(in_valid[0]),
      .txa_rxd_ready(in_ready[0]),
      .rxd_txa_sop(in_sop[0]),
      .rxd_txa_eop(in_eop[0]),
      .rxd_txa_data(in_data[0+:128]),
      .hrt_txa_valid(in_valid[1]),
      .txa_hrt_ready(in_ready[1]),
      .hrt_txa_sop(in_sop[1]),
      .hrt_txa_eop(in_eop[1]),
      .hrt_txa_data(in_data[128+:128]),
      .hrt_txa_exp_valid(in_valid[2]),
      .txa_hrt_exp_ready(in_ready[2]),
      .hrt_txa_exp_sop(in_sop[2]),
      .hrt_txa_exp_eop(in_eop[2]),
      .hrt_txa_exp_data(in_data[256+:128]),
      .dma_txa_valid(in_valid[3]),
      .txa_dma_ready(in_ready[3]),
      .dma_txa_sop(in_sop[3]),
      .dma_txa_eop(in_eop[3]),
      .dma_txa_data(in_data[384+:128]),
      .msix_txa_valid(in_valid[4]),
      .txa_msix_ready(in_ready[4]),
      .msix_txa_sop(in_sop[4]),
      .msix_txa_eop(in_eop[4]),
      .msix_txa_data(in_data[512+:128]),
      .atc_txa_inv_valid(in_valid[5]),
      .txa_atc_inv_ready(in_ready[5]),
      .atc_txa_inv_sop(in_sop[5]),
      .atc_txa_inv_eop(in_eop[5]),
      .atc_txa_inv_data(in_data[640+:128]),
      .atc_txa_req_valid(in_valid[6]),
      .txa_atc_req_ready(in_ready[6]),
      .atc_txa_req_sop(in_sop[6]),
      .atc_txa_req_eop(in_eop[6]),
      .atc_txa_req_data(in_data[768+:128]),
      .bus_master_en(bus_master_en),
      .ats_en(ats_en),
      .ctl_flr_busy(ctl_flr_busy),
      .ctl_rid(ctl_rid),
      .txa_ctl_pending(txa_ctl_pending),
      .txa_dma_done(),
      .txa_dma_sent(),
      .txa_msix_done(),
      .txa_msix_sent(),
      .txa_atc_req_done(),
      .txa_atc_req_sent(),
      .txa_atc_req_func(),
      .txa_atc_req_tag()
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // PRODUCER RULES
  reg     [INPUTS-1:0] inside_q;
  reg     [INPUTS-1:0] in_valid_q;
  reg     [INPUTS-1:0] in_ready_q;
  reg     [INPUTS-1:0] in_sop_q;
  reg     [INPUTS-1:0] in_eop_q;
  reg                  rst_n_q;
  integer              p;

  always @(posedge clk) begin
    rst_n_q    <= rst_n;
    in_valid_q <= in_valid;
    in_ready_q <= in_ready;
    in_sop_q   <= in_sop;
    in_eop_q   <= in_eop;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= {INPUTS{1'b0}};
    end else begin
      for (p = 0; p < INPUTS; p = p + 1) begin
        if (in_valid[p] && in_ready[p]) begin
          inside_q[p] <= !in_eop[p];
        end
      end
    end
  end

  // Valid, once high, stays high until the transfer, except that the ring
  // engine and MSI-X may withdraw a first beat. Data is left free while it
  // waits, which covers the rule that it is stable. A TLP starts with its
  // descriptor beat, and a register completion is never the completion of an
  // expired held read.
  always @(*) begin
    for (p = 0; p < INPUTS; p = p + 1) begin
      if (rst_n && rst_n_q && in_valid_q[p] && !in_ready_q[p]) begin
        if (in_valid[p]) begin
          assume (in_sop[p] == in_sop_q[p] && in_eop[p] == in_eop_q[p]);
        end else begin
          assume (WITHDRAW[p] && in_sop_q[p]);
        end
      end
      if (in_valid[p]) begin
        assume (in_sop[p] == !inside_q[p]);
      end
    end
    if (in_valid[RXD] && in_sop[RXD]) begin
      assume (!in_data[CD_EXPIRED]);
    end
  end

  // TLPS ENQUEUED AND STARTED ON TX
  // The stream feeds the output buffer in TX order, or drops a withdrawn
  // TLP, which then counts as gone for the completions behind it.
  wire [INPUTS-1:0] first = in_valid & in_ready & in_sop;
  wire posted_first = first[3] || first[4] || first[5];  // ring engine, MSI-X, invalidations
  wire stream = dut.stream;
  wire [2:0] stream_port = dut.cur_port_q;
  wire stream_sop = dut.beat_sop[stream_port];
  wire stream_eop = dut.beat_eop[stream_port];
  wire posted_sent = stream && stream_sop && stream_port == PST;
  wire rxd_sent = stream && stream_sop && stream_port == RXD;

  reg [4:0] posted_open_q;
  reg [4:0] rxd_open_q;
  reg follow_q;
  reg [4:0] owed_q;  // posted TLPs the followed completion must wait for
  reg [4:0] ahead_q;  // register completions ahead of it

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_open_q <= 5'd0;
      rxd_open_q    <= 5'd0;
      follow_q      <= 1'b0;
      owed_q        <= 5'd0;
      ahead_q       <= 5'd0;
    end else begin
      posted_open_q <= posted_open_q + posted_first - posted_sent;
      rxd_open_q    <= rxd_open_q + first[RXD] - rxd_sent;
      if (!follow_q) begin
        if (mark && first[RXD]) begin
          follow_q <= 1'b1;
          owed_q   <= posted_open_q - posted_sent;
          ahead_q  <= rxd_open_q - rxd_sent;
        end
      end else begin
        if (posted_sent && owed_q != 5'd0) begin
          owed_q <= owed_q - 1'b1;
        end
        if (rxd_sent) begin
          if (ahead_q == 5'd0) begin
            follow_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end
    end
  end

  // STREAM STATE
  reg       stream_inside_q;
  reg [2:0] stream_port_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_inside_q <= 1'b0;
      stream_port_q   <= 3'd0;
    end else if (stream) begin
      stream_inside_q <= !stream_eop;
      stream_port_q   <= stream_port;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n && follow_q && rxd_sent && ahead_q == 5'd0) begin
      txa_posted_first : assert (owed_q == 5'd0);
    end
    if (rst_n && stream) begin
      if (stream_inside_q) begin
        txa_whole : assert (stream_port == stream_port_q && !stream_sop);
      end else begin
        txa_start : assert (stream_sop);
      end
    end
  end

endmodule
