// Function control: requester IDs, FLR sequencing, the error port and the PF global registers.
`include "cm_widths.vh"

module cm_ctl (
    input wire clk,
    input wire rst_n,

    // SIDEBAND
    input  wire [ `CM_NFUNC-1:0] flr_req,
    output wire [ `CM_NFUNC-1:0] flr_done,
    input  wire                  vf_enable,
    input  wire [`CM_FUNC_W-1:0] num_vfs,
    input  wire [ `CM_RID_W-1:0] pf_rid,
    input  wire [          15:0] first_vf_offset,
    input  wire [          15:0] vf_stride,

    // ERROR PORT
    output wire                      err_valid,
    input  wire                      err_ready,
    output wire [    `CM_FUNC_W-1:0] err_func,
    output wire [`CM_ERR_TYPE_W-1:0] err_type,
    output wire                      err_hdr_valid,
    output wire                      err_overflow,
    output wire [    `CM_BEAT_W-1:0] err_hdr,

    // FUNCTION STATE
    output wire [`CM_NFUNC*`CM_RID_W-1:0] ctl_rid,
    output wire                           ctl_ready,
    output wire [          `CM_NFUNC-1:0] ctl_func_ok,
    output wire [          `CM_NFUNC-1:0] ctl_flr_busy,
    input  wire [          `CM_NFUNC-1:0] hrt_flr_done,
    input  wire [          `CM_NFUNC-1:0] pool_flr_done,
    input  wire [          `CM_NFUNC-1:0] dma_flr_done,
    input  wire [          `CM_NFUNC-1:0] msix_flr_done,
    input  wire [          `CM_NFUNC-1:0] txa_ctl_pending,

    // REPORTS
    input wire                      rxd_ctl_err_valid,
    input wire [    `CM_FUNC_W-1:0] rxd_ctl_err_func,
    input wire [`CM_ERR_TYPE_W-1:0] rxd_ctl_err_type,
    input wire [    `CM_BEAT_W-1:0] rxd_ctl_err_hdr,
    input wire                      atc_ctl_err_valid,
    input wire [    `CM_FUNC_W-1:0] atc_ctl_err_func,
    input wire [    `CM_BEAT_W-1:0] atc_ctl_err_hdr,
    input wire                      pool_ctl_ded_valid,
    input wire [    `CM_FUNC_W-1:0] pool_ctl_ded_func,
    input wire                      cnd_ctl_kat_fail,

    // MSI-X EVENT
    output reg ctl_msix_err,

    // REGISTER BUS
    input  wire                  rb_valid,
    input  wire                  rb_write,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register here is read-only.
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    output reg                   ctl_rb_hit,
    output reg  [          31:0] ctl_rb_rdata
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // REQUESTER IDS
  cm_ctl_rid u_rid (
      .clk            (clk),
      .rst_n          (rst_n),
      .pf_rid         (pf_rid),
      .first_vf_offset(first_vf_offset),
      .vf_stride      (vf_stride),
      .ctl_rid        (ctl_rid),
      .rid_valid      (ctl_ready)
  );

  // FLR
  wire flr_vf_busy;

  cm_ctl_flr u_flr (
      .clk            (clk),
      .rst_n          (rst_n),
      .flr_req        (flr_req),
      .flr_done       (flr_done),
      .vf_enable      (vf_enable),
      .num_vfs        (num_vfs),
      .hrt_flr_done   (hrt_flr_done),
      .pool_flr_done  (pool_flr_done),
      .dma_flr_done   (dma_flr_done),
      .msix_flr_done  (msix_flr_done),
      .txa_ctl_pending(txa_ctl_pending),
      .ctl_flr_busy   (ctl_flr_busy),
      .ctl_func_ok    (ctl_func_ok),
      .flr_vf_busy    (flr_vf_busy)
  );

  // ERROR QUEUE
  wire errq_spill;

  cm_ctl_errq u_errq (
      .clk               (clk),
      .rst_n             (rst_n),
      .rxd_ctl_err_valid (rxd_ctl_err_valid),
      .rxd_ctl_err_func  (rxd_ctl_err_func),
      .rxd_ctl_err_type  (rxd_ctl_err_type),
      .rxd_ctl_err_hdr   (rxd_ctl_err_hdr),
      .atc_ctl_err_valid (atc_ctl_err_valid),
      .atc_ctl_err_func  (atc_ctl_err_func),
      .atc_ctl_err_hdr   (atc_ctl_err_hdr),
      .pool_ctl_ded_valid(pool_ctl_ded_valid),
      .pool_ctl_ded_func (pool_ctl_ded_func),
      .cnd_ctl_kat_fail  (cnd_ctl_kat_fail),
      .err_valid         (err_valid),
      .err_ready         (err_ready),
      .err_func          (err_func),
      .err_type          (err_type),
      .err_hdr_valid     (err_hdr_valid),
      .err_overflow      (err_overflow),
      .err_hdr           (err_hdr),
      .errq_spill        (errq_spill)
  );

  // PF ERROR VECTOR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_msix_err <= 1'b0;
    end else begin
      ctl_msix_err <= errq_spill || cnd_ctl_kat_fail;
    end
  end

  // ERROR COUNTERS
  // A record is counted one cycle after it leaves, because err_ready comes
  // from the controller late in the cycle.
  reg [31:0] ctl_sent_q;
  reg [31:0] ctl_ovf_q;
  reg        sent_q;
  reg        ovf_sent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q     <= 1'b0;
      ovf_sent_q <= 1'b0;
    end else begin
      sent_q     <= err_valid && err_ready;
      ovf_sent_q <= err_valid && err_ready && err_overflow;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sent_q <= 32'b0;
      ctl_ovf_q  <= 32'b0;
    end else if (ctl_flr_busy[0]) begin
      ctl_sent_q <= 32'b0;
      ctl_ovf_q  <= 32'b0;
    end else if (sent_q) begin
      ctl_sent_q <= ctl_sent_q + 1'b1;
      if (ovf_sent_q) begin
        ctl_ovf_q <= ctl_ovf_q + 1'b1;
      end
    end
  end

  // REGISTER DECODE
  wire func_in = rb_func < CM_NFUNC;
  wire func_pf = rb_func == 6'd0;
  wire hit_id = func_in && (rb_addr == CM_FN_ID);
  wire hit_glb_id = func_pf && (rb_addr == CM_GLB_ID);
  wire hit_sent = func_pf && (rb_addr == CM_GLB_ERR_SENT);
  wire hit_ovf = func_pf && (rb_addr == CM_GLB_ERR_OVF);
  wire hit_vf = func_pf && (rb_addr == CM_GLB_VF);
  wire hit = hit_id || hit_glb_id || hit_sent || hit_ovf || hit_vf;

  reg [CM_RID_W-1:0] rid_sel;
  integer f;

  always @* begin
    rid_sel = {CM_RID_W{1'b0}};
    for (f = 0; f < CM_NFUNC; f = f + 1) begin
      if (rb_func == f[CM_FUNC_W-1:0]) begin
        rid_sel = ctl_rid[CM_RID_W*f+:CM_RID_W];
      end
    end
  end

  reg [31:0] glb_vf;

  always @* begin
    glb_vf                              = 32'b0;
    glb_vf[CM_GLB_VF_NUM_LO+:CM_FUNC_W] = num_vfs;
    glb_vf[CM_GLB_VF_ENABLE]            = vf_enable;
    glb_vf[CM_GLB_VF_FLR_BUSY]          = flr_vf_busy;
  end

  wire [31:0] read_value = hit_id ? {rid_sel, 10'b0, rb_func}
      : hit_glb_id ? CM_GLB_ID_VALUE
      : hit_sent ? ctl_sent_q
      : hit_ovf ? ctl_ovf_q
      : hit_vf ? glb_vf
      : 32'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rb_hit   <= 1'b0;
      ctl_rb_rdata <= 32'b0;
    end else begin
      ctl_rb_hit   <= rb_valid && hit;
      ctl_rb_rdata <= (rb_valid && hit && !rb_write) ? read_value : 32'b0;
    end
  end

endmodule
