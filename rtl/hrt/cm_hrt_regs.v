// Held-read tracker registers: per-function read counters, limits and totals.
`include "cm_widths.vh"

module cm_hrt_regs (
    input wire clk,
    input wire rst_n,

    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    // Only HRT_CFG bits 3:0 are writable.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                   hrt_rb_hit,
    output reg  [          31:0] hrt_rb_rdata,

    input wire [`CM_NFUNC-1:0] flr_q,
    input wire [`CM_NFUNC*`CM_HRT_LIMIT_W-1:0] held_flat,  // 4 bits per function

    // one completion sent
    input wire                  done_valid,
    input wire [`CM_FUNC_W-1:0] done_func,
    input wire                  done_busy,
    input wire                  done_expired,

    output wire [`CM_NFUNC*`CM_HRT_LIMIT_W-1:0] limit_flat  // 4 bits per function
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF = CM_NFUNC;
  localparam LW = CM_HRT_LIMIT_W;
  localparam [LW-1:0] LIMIT_MIN = CM_HRT_LIMIT_MIN;
  localparam [LW-1:0] LIMIT_MAX = CM_HRT_LIMIT_MAX;
  localparam [LW-1:0] LIMIT_DEF = CM_HRT_LIMIT_DEF;
  localparam [15:0] CFG_END = CM_HRT_CFG + 4 * NF;

  reg     [LW-1:0] limit_q         [0:NF-1];
  reg     [  31:0] reads_q         [0:NF-1];
  reg     [  31:0] busy_q          [0:NF-1];
  reg     [  31:0] total_busy_q;
  reg     [  31:0] total_expired_q;

  integer          f;

  genvar g;
  generate
    for (g = 0; g < NF; g = g + 1) begin : g_limit
      assign limit_flat[g*LW+:LW] = limit_q[g];
    end
  endgenerate

  // COMPLETION EVENTS
  // A counter is read one cycle after its event, incremented in the next cycle
  // and written in the one after that. Events can come in every cycle (two
  // completion lanes), so a read of a function still in the increment or the
  // write stage takes the value from that stage instead, the younger first.
  reg ev_valid_q;
  reg [CM_FUNC_W-1:0] ev_func_q;
  reg ev_busy_q;
  reg ev_expired_q;
  reg inc_valid_q;
  reg [CM_FUNC_W-1:0] inc_func_q;
  reg inc_busy_q;
  reg [31:0] reads_sel_q;
  reg [31:0] busy_sel_q;
  reg wr_valid_q;
  reg [CM_FUNC_W-1:0] wr_func_q;
  reg wr_busy_q;
  reg [31:0] reads_next_q;
  reg [31:0] busy_next_q;

  wire forward_inc = inc_valid_q && (inc_func_q == ev_func_q);
  wire forward = wr_valid_q && (wr_func_q == ev_func_q);
  wire [31:0] reads_inc = reads_sel_q + 32'd1;
  wire [31:0] busy_inc = busy_sel_q + {31'd0, inc_busy_q};
  wire [NF-1:0] ev_dec = wr_valid_q ? {{(NF - 1) {1'b0}}, 1'b1} << wr_func_q : {NF{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q   <= 1'b0;
      ev_func_q    <= 6'd0;
      ev_busy_q    <= 1'b0;
      ev_expired_q <= 1'b0;
      inc_valid_q  <= 1'b0;
      inc_func_q   <= 6'd0;
      inc_busy_q   <= 1'b0;
      reads_sel_q  <= 32'd0;
      busy_sel_q   <= 32'd0;
      wr_valid_q   <= 1'b0;
      wr_func_q    <= 6'd0;
      wr_busy_q    <= 1'b0;
      reads_next_q <= 32'd0;
      busy_next_q  <= 32'd0;
    end else begin
      ev_valid_q <= done_valid;
      ev_func_q <= done_func;
      ev_busy_q <= done_busy;
      ev_expired_q <= done_expired;
      inc_valid_q <= ev_valid_q;
      inc_func_q <= ev_func_q;
      inc_busy_q <= ev_busy_q;
      reads_sel_q <= forward_inc ? reads_inc : forward ? reads_next_q : reads_q[ev_func_q];
      busy_sel_q   <= forward_inc ? busy_inc :
                      (forward && wr_busy_q) ? busy_next_q : busy_q[ev_func_q];
      wr_valid_q <= inc_valid_q;
      wr_func_q <= inc_func_q;
      wr_busy_q <= inc_busy_q;
      reads_next_q <= reads_inc;
      busy_next_q <= busy_sel_q + 32'd1;
    end
  end

  // DECODE
  wire func_ok = (rb_func < NF);
  wire fn_page = func_ok & (rb_addr[15:5] == 11'd0);
  wire hit_reads = fn_page & (rb_addr[4:0] == CM_FN_READS[4:0]);
  wire hit_busy = fn_page & (rb_addr[4:0] == CM_FN_BUSY[4:0]);
  wire hit_held = fn_page & (rb_addr[4:0] == CM_FN_HELD[4:0]);
  wire pf = (rb_func == 6'd0);
  wire hit_total_busy = pf & (rb_addr == CM_HRT_BUSY);
  wire hit_total_expired = pf & (rb_addr == CM_HRT_EXPIRED);
  wire [CM_FUNC_W-1:0] cfg_index = rb_addr[7:2] - CM_HRT_CFG[7:2];

  wire hit_cfg = pf & (rb_addr >= CM_HRT_CFG) & (rb_addr < CFG_END);

  wire hit = hit_reads | hit_busy | hit_held | hit_cfg | hit_total_busy | hit_total_expired;
  wire cfg_write = rb_valid & rb_write & hit_cfg & rb_be[0];

  wire [LW-1:0] cfg_value = (rb_wdata[LW-1:0] < LIMIT_MIN) ? LIMIT_MIN :
                            (rb_wdata[LW-1:0] > LIMIT_MAX) ? LIMIT_MAX : rb_wdata[LW-1:0];

  // REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < NF; f = f + 1) begin
        limit_q[f] <= LIMIT_DEF;
        reads_q[f] <= 32'd0;
        busy_q[f]  <= 32'd0;
      end
      total_busy_q    <= 32'd0;
      total_expired_q <= 32'd0;
    end else begin
      for (f = 0; f < NF; f = f + 1) begin
        if (flr_q[f]) begin
          reads_q[f] <= 32'd0;
          busy_q[f]  <= 32'd0;
        end else if (ev_dec[f]) begin
          reads_q[f] <= reads_next_q;
          if (wr_busy_q) begin
            busy_q[f] <= busy_next_q;
          end
        end
      end

      if (flr_q[0]) begin
        for (f = 0; f < NF; f = f + 1) begin
          limit_q[f] <= LIMIT_DEF;
        end
        total_busy_q    <= 32'd0;
        total_expired_q <= 32'd0;
      end else begin
        if (cfg_write) begin
          limit_q[cfg_index] <= cfg_value;
        end
        if (ev_valid_q && ev_busy_q) begin
          total_busy_q <= total_busy_q + 32'd1;
        end
        if (ev_valid_q && ev_expired_q) begin
          total_expired_q <= total_expired_q + 32'd1;
        end
      end
    end
  end

  // READ DATA
  reg [31:0] rdata;

  always @(*) begin
    rdata = 32'd0;
    if (hit_reads) begin
      rdata = reads_q[rb_func];
    end
    if (hit_busy) begin
      rdata = busy_q[rb_func];
    end
    if (hit_held) begin
      rdata = {{(CM_WORD_W - LW) {1'b0}}, held_flat[rb_func*LW+:LW]};
    end
    if (hit_cfg) begin
      rdata = {{(32 - LW) {1'b0}}, limit_q[cfg_index]};
    end
    if (hit_total_busy) begin
      rdata = total_busy_q;
    end
    if (hit_total_expired) begin
      rdata = total_expired_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrt_rb_hit   <= 1'b0;
      hrt_rb_rdata <= 32'd0;
    end else begin
      hrt_rb_hit   <= rb_valid & hit;
      hrt_rb_rdata <= (rb_valid & hit & ~rb_write) ? rdata : 32'd0;
    end
  end

endmodule
