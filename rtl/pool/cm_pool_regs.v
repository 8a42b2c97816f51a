// Pool manager registers on the register bus.
`include "cm_widths.vh"

module cm_pool_regs (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    input  wire [          31:0] rb_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           3:0] rb_be,         // no pool field has writable bits in bytes 2 and 3
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                   pool_rb_hit,
    output reg  [          31:0] pool_rb_rdata,

    // STATUS IN
    input wire [            `CM_NFUNC-1:0] flr_busy,
    input wire [`CM_NFUNC*`CM_LEVEL_W-1:0] level,
    input wire                             take_valid,
    input wire [           `CM_FUNC_W-1:0] take_func,
    input wire [           `CM_TAKE_W-1:0] take_words,
    input wire                             ded_valid,
    input wire [           `CM_FUNC_W-1:0] ded_func,
    input wire                             sec_valid,
    input wire                             zero_busy,
    input wire                             seed_stat_valid,
    input wire [           `CM_FUNC_W-1:0] seed_stat_func,

    // CONFIGURATION OUT
    output wire [`CM_NFUNC*`CM_WEIGHT_W-1:0] cfg_weight,
    output wire [   `CM_NFUNC*`CM_CAP_W-1:0] cfg_cap,
    output reg                               zero_go,
    output reg                               zero_all,
    output reg  [            `CM_FUNC_W-1:0] zero_func
);

  // The include files are shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  function [CM_WEIGHT_W-1:0] clamp_weight;
    input [3:0] value;
    begin
      if (value < CM_WEIGHT_MIN) begin
        clamp_weight = CM_WEIGHT_MIN;
      end else if (value > CM_WEIGHT_MAX) begin
        clamp_weight = CM_WEIGHT_MAX;
      end else begin
        clamp_weight = value;
      end
    end
  endfunction

  function [CM_CAP_W-1:0] clamp_cap;
    input [6:0] value;
    begin
      if (value < CM_CAP_MIN) begin
        clamp_cap = CM_CAP_MIN;
      end else if (value > CM_CAP_MAX) begin
        clamp_cap = CM_CAP_MAX;
      end else begin
        clamp_cap = value;
      end
    end
  endfunction

  reg [31:0] ded_count_q[0:CM_NFUNC-1];
  reg [31:0] words_count_q[0:CM_NFUNC-1];
  reg [31:0] seeds_count_q[0:CM_NFUNC-1];
  reg [CM_WEIGHT_W-1:0] weight_q[0:CM_NFUNC-1];
  reg [CM_CAP_W-1:0] cap_q[0:CM_NFUNC-1];
  reg [31:0] sec_total_q;
  reg [31:0] ded_total_q;

  // DECODE
  wire func_ok = (rb_func < CM_NFUNC);
  wire pf = (rb_func == 6'd0);
  wire [CM_FUNC_W-1:0] cfg_index = rb_addr[7:2];
  wire hit_level = func_ok && (rb_addr == CM_FN_LEVEL);
  wire hit_ded = func_ok && (rb_addr == CM_FN_DED);
  wire hit_words = func_ok && (rb_addr == CM_FN_WORDS);
  wire hit_seeds = func_ok && (rb_addr == CM_FN_SEEDS);
  wire hit_zero = pf && (rb_addr == CM_POOL_ZERO);
  wire hit_sec_total = pf && (rb_addr == CM_POOL_SEC);
  wire hit_ded_total = pf && (rb_addr == CM_POOL_DED);
  wire hit_cfg = pf && (rb_addr[15:8] == CM_POOL_CFG[15:8]) && (cfg_index < CM_NFUNC);
  wire                   hit_any = hit_level || hit_ded || hit_words || hit_seeds || hit_zero ||
                                   hit_sec_total || hit_ded_total || hit_cfg;
  wire cfg_write = rb_valid && rb_write && hit_cfg;
  wire zero_write = rb_valid && rb_write && hit_zero;

  // READ DATA
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (hit_level) begin
      read_value[CM_LEVEL_W-1:0] = flr_busy[rb_func] ? {CM_LEVEL_W{1'b0}} :
                                   level[rb_func*CM_LEVEL_W+:CM_LEVEL_W];
    end
    if (hit_ded) begin
      read_value = ded_count_q[rb_func];
    end
    if (hit_words) begin
      read_value = words_count_q[rb_func];
    end
    if (hit_seeds) begin
      read_value = seeds_count_q[rb_func];
    end
    if (hit_zero) begin
      read_value[CM_POOL_ZERO_FUNC_LO+:CM_FUNC_W] = zero_func;
      read_value[CM_POOL_ZERO_ALL] = zero_all;
      read_value[CM_POOL_ZERO_BUSY] = zero_busy;
    end
    if (hit_sec_total) begin
      read_value = sec_total_q;
    end
    if (hit_ded_total) begin
      read_value = ded_total_q;
    end
    if (hit_cfg) begin
      read_value[CM_POOL_CFG_WEIGHT_LO+:CM_WEIGHT_W] = weight_q[cfg_index];
      read_value[CM_POOL_CFG_CAP_LO+:CM_CAP_W] = cap_q[cfg_index];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_rb_hit   <= 1'b0;
      pool_rb_rdata <= 32'd0;
    end else begin
      pool_rb_hit   <= rb_valid && hit_any;
      pool_rb_rdata <= (rb_valid && hit_any && !rb_write) ? read_value : 32'd0;
    end
  end

  // GRANTED WORDS
  // The take is decoded into one bit per function a cycle ahead of the add,
  // to keep the decode and the fan-out to 33 counters out of the adder's cycle.
  reg [ CM_NFUNC-1:0] take_hit_q;
  reg [CM_TAKE_W-1:0] take_words_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_hit_q   <= {CM_NFUNC{1'b0}};
      take_words_q <= 5'd0;
    end else begin
      take_hit_q   <= take_valid ? {{(CM_NFUNC - 1) {1'b0}}, 1'b1} << take_func : {CM_NFUNC{1'b0}};
      take_words_q <= take_words;
    end
  end

  // PER-FUNCTION REGISTERS
  genvar f;
  generate
    for (f = 0; f < CM_NFUNC; f = f + 1) begin : g_func
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ded_count_q[f]   <= 32'd0;
          words_count_q[f] <= 32'd0;
          seeds_count_q[f] <= 32'd0;
        end else if (flr_busy[f]) begin
          ded_count_q[f]   <= 32'd0;
          words_count_q[f] <= 32'd0;
          seeds_count_q[f] <= 32'd0;
        end else begin
          if (ded_valid && ded_func == f) begin
            ded_count_q[f] <= ded_count_q[f] + 32'd1;
          end
          if (take_hit_q[f]) begin
            words_count_q[f] <= words_count_q[f] + {27'd0, take_words_q};
          end
          if (seed_stat_valid && seed_stat_func == f) begin
            seeds_count_q[f] <= seeds_count_q[f] + 32'd1;
          end
        end
      end

      // POOL_CFG belongs to the PF, so only a PF reset returns it to defaults
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          weight_q[f] <= CM_WEIGHT_DEF;
          cap_q[f]    <= CM_CAP_DEF;
        end else if (flr_busy[0]) begin
          weight_q[f] <= CM_WEIGHT_DEF;
          cap_q[f]    <= CM_CAP_DEF;
        end else if (cfg_write && cfg_index == f) begin
          if (rb_be[0]) begin
            weight_q[f] <= clamp_weight(rb_wdata[3:0]);
          end
          if (rb_be[1]) begin
            cap_q[f] <= clamp_cap(rb_wdata[14:8]);
          end
        end
      end

      assign cfg_weight[f*CM_WEIGHT_W+:CM_WEIGHT_W] = weight_q[f];
      assign cfg_cap[f*CM_CAP_W+:CM_CAP_W]          = cap_q[f];
    end
  endgenerate

  // GLOBAL COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_total_q <= 32'd0;
      ded_total_q <= 32'd0;
    end else if (flr_busy[0]) begin
      sec_total_q <= 32'd0;
      ded_total_q <= 32'd0;
    end else begin
      if (sec_valid) begin
        sec_total_q <= sec_total_q + 32'd1;
      end
      if (ded_valid) begin
        ded_total_q <= ded_total_q + 32'd1;
      end
    end
  end

  // ZEROIZE COMMAND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_go   <= 1'b0;
      zero_all  <= 1'b0;
      zero_func <= 6'd0;
    end else begin
      zero_go <= 1'b0;
      if (flr_busy[0]) begin
        zero_all  <= 1'b0;
        zero_func <= 6'd0;
      end else if (zero_write) begin
        if (rb_be[0]) begin
          zero_func <= rb_wdata[CM_POOL_ZERO_FUNC_LO+:CM_FUNC_W];
        end
        if (rb_be[1]) begin
          zero_all <= rb_wdata[CM_POOL_ZERO_ALL];
          zero_go  <= rb_wdata[CM_POOL_ZERO_GO];
        end
      end
    end
  end

endmodule
