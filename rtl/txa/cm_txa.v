// TX arbiter: builds every TLP header and merges the four producer ports onto TX.
`include "cm_widths.vh"

module cm_txa (
    input wire clk,
    input wire rst_n,

    // TX
    output wire                  tx_valid,
    input  wire                  tx_ready,
    output wire                  tx_sop,
    output wire                  tx_eop,
    output wire [`CM_BEAT_W-1:0] tx_data,

    // CREDIT LIMITS
    input wire [ `CM_CRED_HDR_W-1:0] cred_ph_limit,
    input wire [`CM_CRED_DATA_W-1:0] cred_pd_limit,
    input wire [ `CM_CRED_HDR_W-1:0] cred_nph_limit,
    input wire [`CM_CRED_DATA_W-1:0] cred_npd_limit,
    input wire [ `CM_CRED_HDR_W-1:0] cred_cplh_limit,
    input wire [`CM_CRED_DATA_W-1:0] cred_cpld_limit,
    input wire                       cred_ph_inf,
    input wire                       cred_pd_inf,
    input wire                       cred_nph_inf,
    input wire                       cred_npd_inf,
    input wire                       cred_cplh_inf,
    input wire                       cred_cpld_inf,

    // REGISTER COMPLETIONS
    input  wire                  rxd_txa_valid,
    output wire                  txa_rxd_ready,
    input  wire                  rxd_txa_sop,
    input  wire                  rxd_txa_eop,
    input  wire [`CM_BEAT_W-1:0] rxd_txa_data,

    // ENTROPY COMPLETIONS
    input  wire                  hrt_txa_valid,
    output wire                  txa_hrt_ready,
    input  wire                  hrt_txa_sop,
    input  wire                  hrt_txa_eop,
    input  wire [`CM_BEAT_W-1:0] hrt_txa_data,

    // EXPIRED ENTROPY COMPLETIONS
    input  wire                  hrt_txa_exp_valid,
    output wire                  txa_hrt_exp_ready,
    input  wire                  hrt_txa_exp_sop,
    input  wire                  hrt_txa_exp_eop,
    input  wire [`CM_BEAT_W-1:0] hrt_txa_exp_data,

    // RING WRITES
    input  wire                  dma_txa_valid,
    output wire                  txa_dma_ready,
    input  wire                  dma_txa_sop,
    input  wire                  dma_txa_eop,
    input  wire [`CM_BEAT_W-1:0] dma_txa_data,

    // MSI-X MESSAGES
    input  wire                  msix_txa_valid,
    output wire                  txa_msix_ready,
    input  wire                  msix_txa_sop,
    input  wire                  msix_txa_eop,
    input  wire [`CM_BEAT_W-1:0] msix_txa_data,

    // INVALIDATE COMPLETIONS
    input  wire                  atc_txa_inv_valid,
    output wire                  txa_atc_inv_ready,
    input  wire                  atc_txa_inv_sop,
    input  wire                  atc_txa_inv_eop,
    input  wire [`CM_BEAT_W-1:0] atc_txa_inv_data,

    // TRANSLATION REQUESTS
    input  wire                  atc_txa_req_valid,
    output wire                  txa_atc_req_ready,
    input  wire                  atc_txa_req_sop,
    input  wire                  atc_txa_req_eop,
    input  wire [`CM_BEAT_W-1:0] atc_txa_req_data,

    // SIDEBAND AND FUNCTION CONTROL
    input  wire [          `CM_NFUNC-1:0] bus_master_en,
    input  wire [          `CM_NFUNC-1:0] ats_en,          // registered once at the top
    input  wire [          `CM_NFUNC-1:0] ctl_flr_busy,
    input  wire [`CM_NFUNC*`CM_RID_W-1:0] ctl_rid,
    output wire [          `CM_NFUNC-1:0] txa_ctl_pending,

    // TAKEN TLPS STARTED OR WITHDRAWN, oldest first for each producer
    output reg                  txa_dma_done,
    output reg                  txa_dma_sent,
    output reg                  txa_msix_done,
    output reg                  txa_msix_sent,
    output reg                  txa_atc_req_done,
    output reg                  txa_atc_req_sent,
    output reg [`CM_FUNC_W-1:0] txa_atc_req_func,
    output reg [ `CM_TAG_W-1:0] txa_atc_req_tag
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files hold more fields than one module uses.
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = CM_TXA_PORTS;
  localparam RXD = 0;
  localparam HRT = 1;
  localparam EXP = 2;
  localparam PST = 3;
  localparam REQ = 4;

  localparam KIND_CPL = 0;
  localparam KIND_PST = 1;
  localparam KIND_REQ = 2;

  // Posted producers, in the order of the merge's inputs
  localparam [1:0] SRC_DMA = 2'd0;
  localparam [1:0] SRC_MSIX = 2'd1;
  localparam [1:0] SRC_INV = 2'd2;

  localparam NF = CM_NFUNC;

  localparam BUF_DEPTH = 8;
  localparam BUF_AW = 3;
  localparam SNAP_W = CM_SNAP_W;
  localparam PEND_W = 6;  // TLPs of one function held, at most 48
  localparam OUT_W = CM_FUNC_W + 3 + CM_BEAT_W;

  function kill_of;
    input [NF-1:0] vec;
    input [CM_FUNC_W-1:0] f;
    integer i;
    begin
      kill_of = 1'b0;
      for (i = 0; i < NF; i = i + 1) begin
        if ({26'd0, f} == i) begin
          kill_of = vec[i];
        end
      end
    end
  endfunction

  // WITHDRAWAL
  // Memory requests of a function stop when its bus mastering is off or it
  // enters FLR, and translation requests also when its ATS enable is low.
  // Bus mastering and FLR are registered here, so all three act from the
  // cycle after they change at the top. A TLP whose first beat has reached
  // the output buffer is sent whole.
  reg  [NF-1:0] master_q;
  reg  [NF-1:0] flr_q;
  reg  [NF-1:0] kill_req_q;
  reg  [NF-1:0] kill_xlat_q;
  wire [NF-1:0] kill_req = ~master_q | flr_q;
  wire [NF-1:0] kill_xlat = kill_req | ~ats_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_q    <= {NF{1'b0}};
      flr_q       <= {NF{1'b0}};
      kill_req_q  <= {NF{1'b1}};
      kill_xlat_q <= {NF{1'b1}};
    end else begin
      master_q    <= bus_master_en;
      flr_q       <= ctl_flr_busy;
      kill_req_q  <= kill_req;
      kill_xlat_q <= kill_xlat;
    end
  end

  // POSTED MERGE
  wire                 pst_valid;
  wire                 pst_ready;
  wire                 pst_sop;
  wire                 pst_eop;
  wire [CM_BEAT_W-1:0] pst_data;
  wire [          1:0] pst_src;

  cm_txa_pmux u_pmux (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid({atc_txa_inv_valid, msix_txa_valid, dma_txa_valid}),
      .in_ready({txa_atc_inv_ready, txa_msix_ready, txa_dma_ready}),
      .in_sop({atc_txa_inv_sop, msix_txa_sop, dma_txa_sop}),
      .in_eop({atc_txa_inv_eop, msix_txa_eop, dma_txa_eop}),
      .in_data({atc_txa_inv_data, msix_txa_data, dma_txa_data}),
      .out_valid(pst_valid),
      .out_ready(pst_ready),
      .out_sop(pst_sop),
      .out_eop(pst_eop),
      .out_data(pst_data),
      .out_src(pst_src)
  );

  // PORT BUSES
  wire [PORTS-1:0] in_valid = {
    atc_txa_req_valid, pst_valid, hrt_txa_exp_valid, hrt_txa_valid, rxd_txa_valid
  };
  wire [PORTS-1:0] in_sop = {atc_txa_req_sop, pst_sop, hrt_txa_exp_sop, hrt_txa_sop, rxd_txa_sop};
  wire [PORTS-1:0] in_eop = {atc_txa_req_eop, pst_eop, hrt_txa_exp_eop, hrt_txa_eop, rxd_txa_eop};
  wire [PORTS*CM_BEAT_W-1:0] in_data = {
    atc_txa_req_data, pst_data, hrt_txa_exp_data, hrt_txa_data, rxd_txa_data
  };
  wire [PORTS-1:0] in_ready;

  assign {txa_atc_req_ready, pst_ready, txa_hrt_exp_ready, txa_hrt_ready, txa_rxd_ready} = in_ready;

  wire [        PORTS-1:0] in_first = in_valid & in_ready & in_sop;

  // POSTED COUNTS
  // A register completion keeps the number of posted TLPs taken up to its
  // own first beat and waits until as many have been granted.
  reg  [       SNAP_W-1:0] posted_in_q;
  reg  [       SNAP_W-1:0] posted_out_q;
  wire [       SNAP_W-1:0] posted_in_now = posted_in_q + {{(SNAP_W - 1) {1'b0}}, in_first[PST]};

  wire                     grant;
  wire [CM_TXA_PORT_W-1:0] grant_port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_in_q  <= {SNAP_W{1'b0}};
      posted_out_q <= {SNAP_W{1'b0}};
    end else begin
      posted_in_q <= posted_in_now;
      if (grant && grant_port == PST) begin
        posted_out_q <= posted_out_q + 1'b1;
      end
    end
  end

  // PORTS
  wire [          PORTS-1:0] head_valid;
  wire [PORTS*CM_FUNC_W-1:0] head_func;
  wire [PORTS*CM_NEED_W-1:0] head_need;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the register completions wait on the posted count.
  wire [   PORTS*SNAP_W-1:0] head_snap;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        PORTS*2-1:0] head_src;
  wire [          PORTS-1:0] head_kill;
  wire [          PORTS-1:0] head_flr;
  wire [          PORTS-1:0] any_expired;
  wire [          PORTS-1:0] head_take;
  wire [          PORTS-1:0] beat_valid;
  wire [          PORTS-1:0] beat_sop;
  wire [          PORTS-1:0] beat_eop;
  wire [PORTS*CM_BEAT_W-1:0] beat_data;
  wire [          PORTS-1:0] beat_take;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      cm_txa_port #(
          .KIND (p == PST ? KIND_PST : (p == REQ ? KIND_REQ : KIND_CPL)),
          .DEPTH(BUF_DEPTH),
          .AW   (BUF_AW)
      ) u_port (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(in_valid[p]),
          .in_ready(in_ready[p]),
          .in_sop(in_sop[p]),
          .in_eop(in_eop[p]),
          .in_data(in_data[p*CM_BEAT_W+:CM_BEAT_W]),
          .in_snap(p == RXD ? posted_in_now : {SNAP_W{1'b0}}),
          .in_src(p == PST ? pst_src : 2'd0),
          .ctl_rid(ctl_rid),
          .kill(p == PST ? kill_req : (p == REQ ? kill_xlat : {NF{1'b0}})),
          .kill_prev(p == PST ? kill_req_q : (p == REQ ? kill_xlat_q : {NF{1'b0}})),
          .head_valid(head_valid[p]),
          .head_func(head_func[p*CM_FUNC_W+:CM_FUNC_W]),
          .head_need(head_need[p*CM_NEED_W+:CM_NEED_W]),
          .head_snap(head_snap[p*SNAP_W+:SNAP_W]),
          .head_src(head_src[p*2+:2]),
          .head_kill(head_kill[p]),
          .head_flr(head_flr[p]),
          .any_expired(any_expired[p]),
          .head_take(head_take[p]),
          .beat_valid(beat_valid[p]),
          .beat_sop(beat_sop[p]),
          .beat_eop(beat_eop[p]),
          .beat_data(beat_data[p*CM_BEAT_W+:CM_BEAT_W]),
          .beat_take(beat_take[p])
      );

      assign head_take[p] = grant && (grant_port == p);
    end
  endgenerate

  // CREDITS
  // A withdrawn head takes no credit, and a TLP withdrawn after its grant
  // gives back what it took.
  wire [PORTS-1:0] cred_ok;
  wire [CM_NEED_W-1:0] grant_need = head_need[grant_port*CM_NEED_W+:CM_NEED_W];
  wire give_p;
  wire give_np;
  reg [CM_NEED_W-1:0] cur_need_q;

  cm_txa_cred #(
      .CANDIDATES(3)
  ) u_cred_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_limit(cred_cplh_limit),
      .data_limit(cred_cpld_limit),
      .hdr_inf(cred_cplh_inf),
      .data_inf(cred_cpld_inf),
      .need(head_need[EXP*CM_NEED_W+CM_NEED_W-1:RXD*CM_NEED_W]),
      .ok(cred_ok[EXP:RXD]),
      .take(head_take[RXD] || head_take[HRT] || head_take[EXP]),
      .take_need(grant_need),
      .give(1'b0),
      .give_need({CM_NEED_W{1'b0}})
  );

  cm_txa_cred #(
      .CANDIDATES(1)
  ) u_cred_p (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_limit(cred_ph_limit),
      .data_limit(cred_pd_limit),
      .hdr_inf(cred_ph_inf),
      .data_inf(cred_pd_inf),
      .need(head_need[PST*CM_NEED_W+:CM_NEED_W]),
      .ok(cred_ok[PST]),
      .take(head_take[PST] && !head_kill[PST]),
      .take_need(grant_need),
      .give(give_p),
      .give_need(cur_need_q)
  );

  cm_txa_cred #(
      .CANDIDATES(1)
  ) u_cred_np (
      .clk(clk),
      .rst_n(rst_n),
      .hdr_limit(cred_nph_limit),
      .data_limit(cred_npd_limit),
      .hdr_inf(cred_nph_inf),
      .data_inf(cred_npd_inf),
      .need(head_need[REQ*CM_NEED_W+:CM_NEED_W]),
      .ok(cred_ok[REQ]),
      .take(head_take[REQ] && !head_kill[REQ]),
      .take_need(grant_need),
      .give(give_np),
      .give_need(cur_need_q)
  );

  // ORDER
  wire [SNAP_W-1:0] posted_ahead = head_snap[RXD*SNAP_W+:SNAP_W] - posted_out_q;
  wire posted_done = posted_ahead[SNAP_W-1] || (posted_ahead == {SNAP_W{1'b0}});

  wire [PORTS-1:0] ready = head_valid & (cred_ok | head_kill) & {{(PORTS - 1) {1'b1}}, posted_done};

  // ARBITER
  // A TLP starts when its first beat enters the output buffer. An expired
  // completion may still overtake a granted TLP that has not started (the
  // buffer is full while TX stalls): the granted TLP is parked and resumes
  // once no expired completion is ready at the end of the one streaming. Its
  // head was already taken and its credits counted, so nothing is undone.
  // A withdrawn TLP is granted like any other, and its beats then leave the
  // port buffer without entering the output buffer.
  reg cur_active_q;
  reg cur_started_q;
  reg [CM_TXA_PORT_W-1:0] cur_port_q;
  reg [CM_FUNC_W-1:0] cur_func_q;
  reg [1:0] cur_src_q;
  reg cur_mark_q;
  reg cur_credit_q;  // credits were counted at the grant
  reg cur_drop_q;  // its beats are being dropped
  reg cur_flr_q;  // left out of the pending count
  reg parked_q;
  reg [CM_TXA_PORT_W-1:0] parked_port_q;
  reg [CM_FUNC_W-1:0] parked_func_q;
  reg [1:0] parked_src_q;
  reg [CM_NEED_W-1:0] parked_need_q;
  reg parked_mark_q;
  reg parked_flr_q;
  wire out_full;
  wire cur_beat_valid = beat_valid[cur_port_q];
  wire cur_beat_eop = beat_eop[cur_port_q];

  wire cur_may_drop = (cur_port_q == REQ) || ((cur_port_q == PST) && (cur_src_q != SRC_INV));
  wire [NF-1:0] cur_kill_vec = (cur_port_q == REQ) ? kill_xlat : kill_req;
  wire cur_kill = cur_may_drop && (cur_mark_q || kill_of(cur_kill_vec, cur_func_q));
  wire parked_may_drop = (parked_port_q == REQ) ||
      ((parked_port_q == PST) && (parked_src_q != SRC_INV));
  wire [NF-1:0] parked_kill_vec = (parked_port_q == REQ) ? kill_xlat : kill_req;
  wire parked_kill = parked_may_drop && (parked_mark_q || kill_of(parked_kill_vec, parked_func_q));
  wire withdraw = cur_active_q && (cur_started_q ? cur_drop_q : cur_kill);
  wire stream = cur_active_q && cur_beat_valid && (withdraw || !out_full);
  wire push = stream && !withdraw;
  wire first = stream && !cur_started_q;
  wire cur_done = stream && cur_beat_eop;
  wire open = !cur_active_q || (cur_done && !parked_q);
  wire waiting = cur_active_q && !cur_started_q && !stream && !parked_q && (cur_port_q != EXP);
  wire open_urgent = waiting || (cur_done && parked_q);

  cm_txa_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .expired(any_expired),
      .open(open),
      .open_urgent(open_urgent),
      .open_port(parked_q ? parked_port_q : cur_port_q),
      .grant(grant),
      .grant_port(grant_port)
  );

  wire park = grant && waiting;
  wire resume = cur_done && parked_q && !grant;

  // STREAM
  // A parked TLP was granted with its credits counted and keeps collecting
  // its mark while it waits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_active_q  <= 1'b0;
      cur_started_q <= 1'b0;
      cur_port_q    <= {CM_TXA_PORT_W{1'b0}};
      cur_func_q    <= {CM_FUNC_W{1'b0}};
      cur_src_q     <= 2'd0;
      cur_need_q    <= {CM_NEED_W{1'b0}};
      cur_mark_q    <= 1'b0;
      cur_credit_q  <= 1'b0;
      cur_drop_q    <= 1'b0;
      cur_flr_q     <= 1'b0;
      parked_q      <= 1'b0;
      parked_port_q <= {CM_TXA_PORT_W{1'b0}};
      parked_func_q <= {CM_FUNC_W{1'b0}};
      parked_src_q  <= 2'd0;
      parked_need_q <= {CM_NEED_W{1'b0}};
      parked_mark_q <= 1'b0;
      parked_flr_q  <= 1'b0;
    end else begin
      cur_mark_q <= cur_kill;
      if (grant) begin
        cur_active_q  <= 1'b1;
        cur_started_q <= 1'b0;
        cur_port_q    <= grant_port;
        cur_func_q    <= head_func[grant_port*CM_FUNC_W+:CM_FUNC_W];
        cur_src_q     <= head_src[grant_port*2+:2];
        cur_need_q    <= grant_need;
        cur_mark_q    <= head_kill[grant_port];
        cur_credit_q  <= !head_kill[grant_port];
        cur_drop_q    <= 1'b0;
        cur_flr_q     <= head_flr[grant_port];
      end else if (resume) begin
        cur_started_q <= 1'b0;
        cur_port_q    <= parked_port_q;
        cur_func_q    <= parked_func_q;
        cur_src_q     <= parked_src_q;
        cur_need_q    <= parked_need_q;
        cur_mark_q    <= parked_kill;
        cur_credit_q  <= 1'b1;
        cur_drop_q    <= 1'b0;
        cur_flr_q     <= parked_flr_q;
      end else if (open) begin
        cur_active_q <= 1'b0;
      end else if (stream) begin
        cur_started_q <= 1'b1;
        cur_drop_q    <= withdraw;
      end

      parked_mark_q <= parked_kill;
      if (park) begin
        parked_q      <= 1'b1;
        parked_port_q <= cur_port_q;
        parked_func_q <= cur_func_q;
        parked_src_q  <= cur_src_q;
        parked_need_q <= cur_need_q;
        parked_mark_q <= cur_kill;
        parked_flr_q  <= cur_flr_q;
      end else if (resume) begin
        parked_q <= 1'b0;
      end
    end
  end

  assign give_p  = first && withdraw && cur_credit_q && (cur_port_q == PST);
  assign give_np = first && withdraw && cur_credit_q && (cur_port_q == REQ);

  // TAKEN TLPS DONE
  // Each producer that may withdraw learns, in order, whether its TLPs
  // started on TX or were dropped here.
  wire [CM_BEAT_W-1:0] req_header = beat_data[REQ*CM_BEAT_W+:CM_BEAT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txa_dma_done     <= 1'b0;
      txa_dma_sent     <= 1'b0;
      txa_msix_done    <= 1'b0;
      txa_msix_sent    <= 1'b0;
      txa_atc_req_done <= 1'b0;
      txa_atc_req_sent <= 1'b0;
      txa_atc_req_func <= {CM_FUNC_W{1'b0}};
      txa_atc_req_tag  <= {CM_TAG_W{1'b0}};
    end else begin
      txa_dma_done <= first && (cur_port_q == PST) && (cur_src_q == SRC_DMA);
      txa_dma_sent <= !withdraw;
      txa_msix_done <= first && (cur_port_q == PST) && (cur_src_q == SRC_MSIX);
      txa_msix_sent <= !withdraw;
      txa_atc_req_done <= first && (cur_port_q == REQ);
      txa_atc_req_sent <= !withdraw;
      txa_atc_req_func <= cur_func_q;
      txa_atc_req_tag <= {
        req_header[CM_H_T9], req_header[CM_H_T8], req_header[CM_DW_W+CM_H_TAG_LO+:8]
      };
    end
  end

  genvar b;
  generate
    for (b = 0; b < PORTS; b = b + 1) begin : g_take
      assign beat_take[b] = stream && (cur_port_q == b);
    end
  endgenerate

  // OUTPUT BUFFER
  // Two entries keep tx_ready out of the arbiter and still carry one beat per
  // cycle. The buffer cannot run dry inside a TLP because the whole TLP waits
  // in its port buffer.
  wire [OUT_W-1:0] out_head;
  wire             out_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  // Fill count not needed.
  cm_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2),
      .AW(1)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data({
        cur_func_q,
        cur_flr_q,
        beat_sop[cur_port_q],
        cur_beat_eop,
        beat_data[cur_port_q*CM_BEAT_W+:CM_BEAT_W]
      }),
      .pop(tx_valid && tx_ready),
      .pop_data(out_head),
      .full(out_full),
      .empty(out_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [CM_FUNC_W-1:0] out_func = out_head[OUT_W-1-:CM_FUNC_W];
  wire                 out_flr = out_head[CM_BEAT_W+2];

  assign tx_valid = !out_empty;
  assign tx_sop   = out_head[CM_BEAT_W+1];
  assign tx_eop   = out_head[CM_BEAT_W];
  assign tx_data  = out_head[CM_BEAT_W-1:0];

  // PENDING TLPS PER FUNCTION
  // Counted from the first beat taken on a port to the last beat sent on TX,
  // or to the first beat dropped. Requests are also counted until they start
  // or are dropped, so that those of a function in FLR, which the arbiter
  // drops whatever the credits, are left out. Completions of requests that RX
  // decode took during an FLR are never counted, so an FLR does not wait for
  // requests that keep arriving while it runs.
  wire tx_last = tx_valid && tx_ready && tx_eop;
  wire rxd_counted = in_first[RXD] && !rxd_txa_data[CM_CD_FLR];
  wire pst_req_first = in_first[PST] && (pst_src != SRC_INV);

  genvar f;
  generate
    for (f = 0; f < CM_NFUNC; f = f + 1) begin : g_pend
      reg [PEND_W-1:0] count_q;
      reg [PEND_W-1:0] requests_q;
      wire [       2:0] arrive = {2'd0, rxd_counted && (rxd_txa_data[CM_CD_FUNC_LO+:CM_FUNC_W] == f)} +
                                 {2'd0, in_first[HRT] && (hrt_txa_data[CM_CD_FUNC_LO+:CM_FUNC_W] == f)} +
                                 {2'd0, in_first[EXP] && (hrt_txa_exp_data[CM_CD_FUNC_LO+:CM_FUNC_W] == f)} +
                                 {2'd0, in_first[PST] && (pst_data[CM_PD_FUNC_LO+:CM_FUNC_W] == f)} +
                                 {2'd0, in_first[REQ] && (atc_txa_req_data[CM_TD_FUNC_LO+:CM_FUNC_W] == f)};
      wire [       1:0] arrive_req = {1'b0, pst_req_first && (pst_data[CM_PD_FUNC_LO+:CM_FUNC_W] == f)} +
                                       {1'b0, in_first[REQ] && (atc_txa_req_data[CM_TD_FUNC_LO+:CM_FUNC_W] == f)};
      wire leave = tx_last && !out_flr && (out_func == f);
      wire dropped = first && withdraw && (cur_func_q == f);
      wire begun = first && cur_may_drop && (cur_func_q == f);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q    <= {PEND_W{1'b0}};
          requests_q <= {PEND_W{1'b0}};
        end else begin
          count_q <= count_q + {{(PEND_W - 3) {1'b0}}, arrive} - {{(PEND_W - 1) {1'b0}}, leave} -
              {{(PEND_W - 1) {1'b0}}, dropped};
          requests_q <= requests_q + {{(PEND_W - 2) {1'b0}}, arrive_req} -
              {{(PEND_W - 1) {1'b0}}, begun};
        end
      end

      assign txa_ctl_pending[f] = (count_q != requests_q) ||
          ((requests_q != {PEND_W{1'b0}}) && !kill_req[f]);
    end
  endgenerate

endmodule
