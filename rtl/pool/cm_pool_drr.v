// Refill scheduling by weighted deficit round robin, with pending counts and write pointers.
`include "cm_widths.vh"

module cm_pool_drr (
    input wire clk,
    input wire rst_n,

    // CONDITIONER
    input  wire                    cnd_pool_valid,
    output wire                    pool_cnd_ready,
    input  wire [`CM_DIGEST_W-1:0] cnd_pool_digest,

    // ACTIVITY
    input wire [ `CM_NFUNC-1:0] hrt_pool_wait,
    input wire                  hrt_pool_act_valid,
    input wire [`CM_FUNC_W-1:0] hrt_pool_act_func,
    input wire [ `CM_NFUNC-1:0] dma_pool_ring_on,
    input wire [ `CM_NFUNC-1:0] seed_active,
    input wire [ `CM_NFUNC-1:0] flr_busy,

    // CONFIGURATION AND POOL STATE
    input wire [`CM_NFUNC*`CM_WEIGHT_W-1:0] cfg_weight,
    input wire [`CM_NFUNC*`CM_CAP_W-1:0] cfg_cap,
    input wire [`CM_NFUNC*`CM_LEVEL_W-1:0] level,
    input wire [`CM_NFUNC-1:0] zeroizing,
    input wire [`CM_NFUNC-1:0] zero_clear,
    output wire [`CM_NFUNC*`CM_LEVEL_W-1:0] pending,
    output wire [`CM_NFUNC-1:0] write_busy,

    // REFILL WRITER
    output reg                     wr_start,
    output reg  [  `CM_FUNC_W-1:0] wr_func,
    output reg  [ `CM_POOL_AW-1:0] wr_base,
    output reg  [`CM_DIGEST_W-1:0] wr_digest,
    input  wire                    commit_valid,
    input  wire [  `CM_FUNC_W-1:0] commit_func
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEFICIT_W = 7;
  localparam ACT_W = 10;
  localparam [DEFICIT_W-1:0] BLOCK_BYTES = CM_BLOCK_BYTES;
  localparam [DEFICIT_W-1:0] PAIR_BYTES = 2 * CM_BLOCK_BYTES;
  localparam [CM_LEVEL_W-1:0] BLOCK_WORDS = CM_DIGEST_WORDS;
  localparam [CM_LEVEL_W-1:0] PAIR_WORDS = 2 * CM_DIGEST_WORDS;

  localparam [2:0] PK_IDLE = 3'd0;
  localparam [2:0] PK_REQ = 3'd1;
  localparam [2:0] PK_SEL = 3'd2;
  localparam [2:0] PK_APPLY = 3'd3;
  localparam [2:0] PK_SETTLE = 3'd4;

  reg [  DEFICIT_W-1:0] deficit_q                                              [0:CM_NFUNC-1];
  reg [ CM_LEVEL_W-1:0] pending_q                                              [0:CM_NFUNC-1];
  reg [ CM_POOL_AW-1:0] wr_ptr_q                                               [0:CM_NFUNC-1];
  reg [      ACT_W-1:0] act_timer_q                                            [0:CM_NFUNC-1];
  reg [   CM_NFUNC-1:0] elig_q;
  reg [   CM_NFUNC-1:0] ring_q;

  // HOLDING REGISTER
  reg                   hold_valid_q;
  reg                   hold_assigned_q;
  reg [  CM_FUNC_W-1:0] hold_func_q;
  reg [CM_DIGEST_W-1:0] hold_digest_q;
  reg                   owed_valid_q;  // second digest of a ring pair
  reg [  CM_FUNC_W-1:0] owed_func_q;
  reg                   writing_q;
  reg [  CM_FUNC_W-1:0] writing_func_q;

  // PICK PIPELINE
  reg [            2:0] pick_state_q;
  reg [            1:0] settle_q;
  reg [   CM_NFUNC-1:0] req_q;
  reg [   CM_NFUNC-1:0] round_q;
  reg [   CM_NFUNC-1:0] upper_q;  // functions at or above the rotation pointer
  reg [  CM_FUNC_W-1:0] pick_q;

  assign pool_cnd_ready = !hold_valid_q;

  // A pool entering FLR or zeroize gives up its digests at once, so none
  // reaches the writer after the drain check has passed.
  wire [CM_NFUNC-1:0] cancel = flr_busy | zeroizing;

  wire hold_cancel = hold_valid_q && hold_assigned_q && cancel[hold_func_q];
  wire owed_cancel = owed_valid_q && cancel[owed_func_q];
  wire owed_take = hold_valid_q && !hold_assigned_q && owed_valid_q && !owed_cancel;
  wire handoff = hold_valid_q && hold_assigned_q && !hold_cancel && !writing_q;
  wire pick_apply = (pick_state_q == PK_APPLY);
  wire pick_wanted = hold_valid_q && !hold_assigned_q && !owed_valid_q;

  // ROTATING PRIORITY
  reg [CM_FUNC_W-1:0] upper_first;
  reg [CM_FUNC_W-1:0] any_first;
  reg upper_found;
  wire [CM_NFUNC-1:0] upper_req = req_q & upper_q;
  integer i;

  always @(*) begin
    upper_first = {CM_FUNC_W{1'b0}};
    any_first   = {CM_FUNC_W{1'b0}};
    upper_found = 1'b0;
    for (i = CM_NFUNC - 1; i >= 0; i = i - 1) begin
      if (upper_req[i]) begin
        upper_first = i[CM_FUNC_W-1:0];
        upper_found = 1'b1;
      end
      if (req_q[i]) begin
        any_first = i[CM_FUNC_W-1:0];
      end
    end
  end

  // PICK SEQUENCE
  // Eligibility and deficits are registered, so every pick waits for the
  // previous pick or round to show in them before it samples again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_state_q <= PK_IDLE;
      settle_q     <= 2'd0;
      pick_q       <= {CM_FUNC_W{1'b0}};
      upper_q      <= {CM_NFUNC{1'b1}};
    end else begin
      case (pick_state_q)
        PK_IDLE: begin
          if (pick_wanted) begin
            pick_state_q <= PK_REQ;
          end
        end
        PK_REQ: begin
          pick_state_q <= PK_SEL;
        end
        PK_SEL: begin
          if (req_q != {CM_NFUNC{1'b0}}) begin
            pick_q       <= upper_found ? upper_first : any_first;
            pick_state_q <= PK_APPLY;
          end else begin
            settle_q     <= 2'd2;
            pick_state_q <= PK_SETTLE;
          end
        end
        PK_APPLY: begin
          upper_q      <= ~(({{(CM_NFUNC - 1) {1'b0}}, 1'b1} << (pick_q + 1'b1)) - 1'b1);
          settle_q     <= 2'd2;
          pick_state_q <= PK_SETTLE;
        end
        default: begin
          if (settle_q != 2'd0) begin
            settle_q <= settle_q - 1'b1;
          end else begin
            pick_state_q <= pick_wanted ? PK_REQ : PK_IDLE;
          end
        end
      endcase
    end
  end

  // HOLDING REGISTER AND PAIRS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q    <= 1'b0;
      hold_assigned_q <= 1'b0;
      hold_func_q     <= {CM_FUNC_W{1'b0}};
      hold_digest_q   <= {CM_DIGEST_W{1'b0}};
      owed_valid_q    <= 1'b0;
      owed_func_q     <= {CM_FUNC_W{1'b0}};
    end else begin
      if (cnd_pool_valid && pool_cnd_ready) begin
        hold_valid_q    <= 1'b1;
        hold_assigned_q <= 1'b0;
        hold_digest_q   <= cnd_pool_digest;
      end else if (handoff) begin
        hold_valid_q    <= 1'b0;
        hold_assigned_q <= 1'b0;
      end else if (hold_cancel) begin
        hold_assigned_q <= 1'b0;
      end else if (owed_take) begin
        hold_assigned_q <= 1'b1;
        hold_func_q     <= owed_func_q;
      end else if (pick_apply) begin
        hold_assigned_q <= 1'b1;
        hold_func_q     <= pick_q;
      end

      if (owed_cancel || owed_take) begin
        owed_valid_q <= 1'b0;
      end else if (pick_apply && ring_q[pick_q]) begin
        owed_valid_q <= 1'b1;
        owed_func_q  <= pick_q;
      end
    end
  end

  // WRITER HANDOFF
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q      <= 1'b0;
      writing_func_q <= {CM_FUNC_W{1'b0}};
      wr_start       <= 1'b0;
      wr_func        <= {CM_FUNC_W{1'b0}};
      wr_base        <= {CM_POOL_AW{1'b0}};
      wr_digest      <= {CM_DIGEST_W{1'b0}};
    end else begin
      wr_start <= handoff;
      if (handoff) begin
        writing_q      <= 1'b1;
        writing_func_q <= hold_func_q;
        wr_func        <= hold_func_q;
        wr_base        <= wr_ptr_q[hold_func_q];
        wr_digest      <= hold_digest_q;
      end else if (commit_valid) begin
        writing_q <= 1'b0;
      end
    end
  end

  // PER-FUNCTION STATE
  genvar f;
  generate
    for (f = 0; f < CM_NFUNC; f = f + 1) begin : g_func
      wire [CM_WEIGHT_W-1:0] weight = cfg_weight[f*CM_WEIGHT_W+:CM_WEIGHT_W];
      wire [CM_CAP_W-1:0] cap = cfg_cap[f*CM_CAP_W+:CM_CAP_W];
      // A seed needs 16 words at once, as a ring entry does, and a cap of 2
      // blocks would stop refill with 9 to 15 words in the pool
      wire [CM_CAP_W-1:0] cap_eff = ((ring_q[f] || seed_active[f]) && cap < CM_CAP_MIN_RING) ?
          CM_CAP_MIN_RING : cap;
      wire [CM_LEVEL_W:0] cap_words = {1'b0, cap_eff, 3'b000};
      wire [CM_LEVEL_W-1:0] grant_words = ring_q[f] ? PAIR_WORDS : BLOCK_WORDS;
      wire [DEFICIT_W-1:0] grant_bytes = ring_q[f] ? PAIR_BYTES : BLOCK_BYTES;
      wire [DEFICIT_W-1:0] quantum = {1'b0, weight, 2'b00};
      wire [CM_LEVEL_W:0] fill = level[f*CM_LEVEL_W+:CM_LEVEL_W] + pending_q[f] + grant_words;
      wire active = (act_timer_q[f] != {ACT_W{1'b0}}) || hrt_pool_wait[f] || ring_q[f] ||
                    seed_active[f];
      wire apply_f = pick_apply && (pick_q == f);
      wire commit_f = commit_valid && (commit_func == f);
      wire writing_f = writing_q && (writing_func_q == f);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_q[f]      <= 1'b0;
          elig_q[f]      <= 1'b0;
          req_q[f]       <= 1'b0;
          round_q[f]     <= 1'b0;
          act_timer_q[f] <= {ACT_W{1'b0}};
        end else begin
          ring_q[f] <= dma_pool_ring_on[f];
          elig_q[f] <= active && (fill <= cap_words) && !flr_busy[f] && !zeroizing[f];
          if (pick_state_q == PK_REQ) begin
            req_q[f]   <= elig_q[f] && (deficit_q[f] >= grant_bytes);
            round_q[f] <= elig_q[f];
          end
          if (hrt_pool_act_valid && hrt_pool_act_func == f) begin
            act_timer_q[f] <= CM_ACTIVE_CYCLES;
          end else if (act_timer_q[f] != {ACT_W{1'b0}}) begin
            act_timer_q[f] <= act_timer_q[f] - 1'b1;
          end
        end
      end

      // An ineligible function earns nothing and keeps its deficit, which so
      // stays below one grant plus one quantum.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit_q[f] <= {DEFICIT_W{1'b0}};
        end else if (zero_clear[f] || flr_busy[f]) begin
          deficit_q[f] <= {DEFICIT_W{1'b0}};
        end else if (apply_f) begin
          deficit_q[f] <= deficit_q[f] - grant_bytes;
        end else if (pick_state_q == PK_SEL && req_q == {CM_NFUNC{1'b0}} && round_q[f]) begin
          deficit_q[f] <= deficit_q[f] + quantum;
        end
      end

      // Refill words not yet at the writer are dropped when the pool starts a zeroize
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q[f] <= {CM_LEVEL_W{1'b0}};
        end else if (cancel[f]) begin
          pending_q[f] <= (writing_f && !commit_f) ? BLOCK_WORDS : {CM_LEVEL_W{1'b0}};
        end else begin
          pending_q[f] <= pending_q[f] + (apply_f ? grant_words : {CM_LEVEL_W{1'b0}}) -
                          (commit_f ? BLOCK_WORDS : {CM_LEVEL_W{1'b0}});
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q[f] <= {CM_POOL_AW{1'b0}};
        end else if (zero_clear[f]) begin
          wr_ptr_q[f] <= {CM_POOL_AW{1'b0}};
        end else if (commit_f) begin
          wr_ptr_q[f] <= wr_ptr_q[f] + BLOCK_WORDS[CM_POOL_AW-1:0];
        end
      end

      assign pending[f*CM_LEVEL_W+:CM_LEVEL_W] = pending_q[f];
      assign write_busy[f] = writing_f;
    end
  endgenerate

endmodule
