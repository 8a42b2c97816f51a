// One noise source: health tests, source state, window packing and block buffers.
`include "cm_widths.vh"

module cm_sfe_src (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    src_bit,
    input  wire                    src_valid,
    input  wire                    recover,        // one cycle after the SRC_CTRL write
    input  wire                    blk_take,
    input  wire                    rel_valid,      // already filtered to this source
    input  wire [  `CM_SLOT_W-1:0] rel_slot,
    input  wire [   `CM_SEQ_W-1:0] seq,
    output wire                    blk_valid,
    output wire                    blk_last,
    output wire [  `CM_SLOT_W-1:0] blk_slot,
    output wire [   `CM_SEQ_W-1:0] blk_seq,
    output wire [ `CM_BLOCK_W-1:0] blk_data,
    output wire [   `CM_NSLOT-1:0] quar,
    output wire                    fill,           // a buffer turns full at this edge
    output wire [`CM_SRC_ST_W-1:0] state,
    output wire                    state_change,
    output wire [  `CM_WORD_W-1:0] count_samples,
    output wire [  `CM_WORD_W-1:0] count_fails,
    output wire [  `CM_WORD_W-1:0] count_drops,
    output wire [  `CM_WORD_W-1:0] count_quars
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_health.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POS_W = 10;
  localparam QUAL_W = 12;
  localparam [POS_W-1:0] POS_BLOCK1 = CM_BLOCK_W[POS_W-1:0];
  localparam [POS_W-1:0] POS_LAST = CM_WINDOW_SAMPLES[POS_W-1:0] - 1'b1;
  localparam [8:0] POS_BLOCK_END = CM_BLOCK_W[8:0] - 1'b1;
  localparam [QUAL_W-1:0] QUAL_DONE = CM_STARTUP_SAMPLES[QUAL_W-1:0] - 1'b1;
  localparam [CM_HEALTH_RCT_W-1:0] RCT_CUTOFF = CM_HEALTH_RCT_CUTOFF;
  localparam [CM_HEALTH_RCT_W-1:0] RCT_ONE = 1;
  localparam [CM_HEALTH_APT_W-1:0] APT_CUTOFF = CM_HEALTH_APT_CUTOFF;
  localparam [CM_HEALTH_APT_W-1:0] APT_ONE = 1;

  // INPUT STAGE
  reg s1_valid_q;
  reg s1_bit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_bit_q   <= 1'b0;
    end else begin
      s1_valid_q <= src_valid;
      s1_bit_q   <= src_bit;
    end
  end

  // HEALTH TESTS
  // A recover restarts the tests with the sample now in stage 1, which was
  // presented in the cycle of the register write.
  reg [POS_W-1:0] pos_q;  // position of the next sample in its window
  reg rct_prev_q;
  reg [CM_HEALTH_RCT_W-1:0] rct_count_q;  // 0 until the first sample
  reg apt_ref_q;
  reg [CM_HEALTH_APT_W-1:0] apt_count_q;

  wire [POS_W-1:0] pos_cur = recover ? {POS_W{1'b0}} : pos_q;
  wire [CM_HEALTH_RCT_W-1:0] rct_cur = recover ? {CM_HEALTH_RCT_W{1'b0}} : rct_count_q;
  wire apt_first = pos_cur == {POS_W{1'b0}};
  wire rct_match = (rct_cur != {CM_HEALTH_RCT_W{1'b0}}) && (s1_bit_q == rct_prev_q);
  wire apt_match = !apt_first && (s1_bit_q == apt_ref_q);
  wire rct_fail = rct_match && (rct_cur == RCT_CUTOFF - RCT_ONE);
  wire apt_fail = apt_match && (apt_count_q == APT_CUTOFF - APT_ONE);

  // Both counts stop at their cutoff, so a long run or a heavy window
  // reports one failure, not one per sample.
  reg [CM_HEALTH_RCT_W-1:0] rct_next;
  reg [CM_HEALTH_APT_W-1:0] apt_next;

  always @(*) begin
    if (!rct_match) rct_next = RCT_ONE;
    else if (rct_cur == RCT_CUTOFF) rct_next = rct_cur;
    else rct_next = rct_cur + RCT_ONE;

    if (apt_first) apt_next = APT_ONE;
    else if (apt_match && (apt_count_q != APT_CUTOFF)) apt_next = apt_count_q + APT_ONE;
    else apt_next = apt_count_q;
  end

  reg s2_valid_q;
  reg s2_bit_q;
  reg s2_fail_q;
  reg s2_first_q;
  reg s2_block1_q;
  reg s2_block_end_q;
  reg s2_last_q;
  reg s2_recover_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q          <= {POS_W{1'b0}};
      rct_prev_q     <= 1'b0;
      rct_count_q    <= {CM_HEALTH_RCT_W{1'b0}};
      apt_ref_q      <= 1'b0;
      apt_count_q    <= {CM_HEALTH_APT_W{1'b0}};
      s2_valid_q     <= 1'b0;
      s2_bit_q       <= 1'b0;
      s2_fail_q      <= 1'b0;
      s2_first_q     <= 1'b0;
      s2_block1_q    <= 1'b0;
      s2_block_end_q <= 1'b0;
      s2_last_q      <= 1'b0;
      s2_recover_q   <= 1'b0;
    end else begin
      s2_recover_q <= recover;
      s2_valid_q   <= s1_valid_q;
      if (s1_valid_q) begin
        pos_q          <= pos_cur + 1'b1;
        rct_prev_q     <= s1_bit_q;
        rct_count_q    <= rct_next;
        apt_count_q    <= apt_next;
        s2_bit_q       <= s1_bit_q;
        s2_fail_q      <= rct_fail || apt_fail;
        s2_first_q     <= apt_first;
        s2_block1_q    <= pos_cur == POS_BLOCK1;
        s2_block_end_q <= pos_cur[8:0] == POS_BLOCK_END;
        s2_last_q      <= pos_cur == POS_LAST;
        if (apt_first) apt_ref_q <= s1_bit_q;
      end else if (recover) begin
        pos_q       <= {POS_W{1'b0}};
        rct_count_q <= {CM_HEALTH_RCT_W{1'b0}};
      end
    end
  end

  // SOURCE STATE
  reg [CM_SRC_ST_W-1:0] state_q;
  reg [QUAL_W-1:0] qual_q;
  reg [CM_SRC_ST_W-1:0] state_next;
  reg [QUAL_W-1:0] qual_next;
  reg [CM_SRC_ST_W-1:0] shown_q;
  reg [CM_SRC_ST_W-1:0] state_prev_q;

  wire [CM_SRC_ST_W-1:0] state_cur = s2_recover_q ? CM_SRC_STARTUP : state_q;
  wire [QUAL_W-1:0] qual_cur = s2_recover_q ? {QUAL_W{1'b0}} : qual_q;

  // The recover reaches the state two cycles after the write, so STARTUP is
  // shown from the first cycle after it. A change from a sample taken before
  // the write is shown first, for a cycle, so that a failure is never hidden.
  wire unshown = (state_q != state_prev_q) || (state_next != state_cur);
  wire [CM_SRC_ST_W-1:0] state_shown =
      ((recover || s2_recover_q) && !unshown) ? CM_SRC_STARTUP : state_q;

  wire sample = s2_valid_q;
  wire fail = s2_valid_q && s2_fail_q;

  always @(*) begin
    state_next = state_cur;
    qual_next  = qual_cur;
    case (state_cur)
      CM_SRC_STARTUP, CM_SRC_DEGRADED: begin
        if (fail) begin
          state_next = CM_SRC_FAILED;
        end else if (sample && (qual_cur == QUAL_DONE)) begin
          state_next = CM_SRC_HEALTHY;
          qual_next  = {QUAL_W{1'b0}};
        end else if (sample) begin
          qual_next = qual_cur + 1'b1;
        end
      end
      CM_SRC_HEALTHY: begin
        if (fail) begin
          state_next = CM_SRC_DEGRADED;
          qual_next  = {QUAL_W{1'b0}};
        end
      end
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CM_SRC_STARTUP;
      qual_q       <= {QUAL_W{1'b0}};
      shown_q      <= CM_SRC_STARTUP;
      state_prev_q <= CM_SRC_STARTUP;
    end else begin
      state_q      <= state_next;
      qual_q       <= qual_next;
      shown_q      <= state_shown;
      state_prev_q <= state_q;
    end
  end

  // BLOCK BUFFERS
  // Two buffers form a ring: head_q is the oldest, wr_q the one filling or
  // next to fill. Discards only ever remove the newest entries.
  reg [1:0] buf_busy_q;
  reg [1:0] buf_full_q;
  reg [1:0] buf_last_q;
  reg [CM_SLOT_W-1:0] buf_slot_q[0:1];
  reg [CM_SEQ_W-1:0] buf_seq_q[0:1];
  reg [CM_BLOCK_W-1:0] buf_data_q[0:1];
  reg head_q;
  reg wr_q;

  // WINDOW AND SLOTS
  reg win_active_q;
  reg win_block1_q;
  reg win_b0_taken_q;
  reg win_b0_buf_q;
  reg [CM_SLOT_W-1:0] win_slot_q;
  reg [CM_NSLOT-1:0] slot_busy_q;
  reg [CM_NSLOT-1:0] quar_q;

  wire take = blk_take && buf_full_q[head_q];
  wire wr_avail = !buf_busy_q[wr_q] || (take && (head_q == wr_q));
  wire b0_take_now = take && win_active_q && !win_b0_taken_q && (head_q == win_b0_buf_q);
  wire handed = win_b0_taken_q || b0_take_now;

  reg [CM_SLOT_W-1:0] slot_pick;
  integer slot_index;

  always @(*) begin
    slot_pick = {CM_SLOT_W{1'b0}};
    for (slot_index = CM_NSLOT - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (!slot_busy_q[slot_index]) slot_pick = slot_index[CM_SLOT_W-1:0];
    end
  end

  wire slot_avail = ~&slot_busy_q;
  wire close_bad = win_active_q && (s2_recover_q || fail);
  wire open_try = sample && s2_first_q && (state_cur == CM_SRC_HEALTHY) && !win_active_q;
  wire open_ok = open_try && slot_avail && wr_avail;
  wire advance = win_active_q && !close_bad && sample;
  wire block0_end = advance && !win_block1_q && s2_block_end_q;
  wire block1_start = advance && s2_block1_q;
  wire block1_end = advance && s2_last_q;
  wire mid_drop = block1_start && !wr_avail;
  wire flush = close_bad && handed;
  wire discard = (close_bad && !handed) || mid_drop;
  wire drop_event = (open_try && !open_ok) || mid_drop;
  wire quar_event = (close_bad && fail && !s2_recover_q) || (flush && s2_recover_q) ||
      (open_ok && fail);

  assign fill = block0_end || block1_end || flush;

  reg [1:0] busy_next;
  reg [1:0] full_next;
  reg [1:0] last_next;
  reg       head_next;
  reg       wr_next;

  always @(*) begin
    busy_next = buf_busy_q;
    full_next = buf_full_q;
    last_next = buf_last_q;
    head_next = head_q;
    wr_next   = wr_q;

    if (take) begin
      busy_next[head_q] = 1'b0;
      full_next[head_q] = 1'b0;
      head_next         = ~head_q;
    end

    if (flush || block1_end) begin
      busy_next[wr_q] = 1'b1;
      full_next[wr_q] = 1'b1;
      last_next[wr_q] = 1'b1;
      wr_next         = ~wr_q;
    end else if (discard) begin
      busy_next[win_b0_buf_q] = 1'b0;
      full_next[win_b0_buf_q] = 1'b0;
      if (win_block1_q) begin
        busy_next[wr_q] = 1'b0;
        full_next[wr_q] = 1'b0;
      end
      wr_next = win_b0_buf_q;
    end else if (block0_end) begin
      full_next[wr_q] = 1'b1;
      last_next[wr_q] = 1'b0;
      wr_next         = ~wr_q;
    end else if (block1_start) begin
      busy_next[wr_q] = 1'b1;
    end else if (open_ok && !fail) begin
      busy_next[wr_q] = 1'b1;
    end
  end

  // Samples always shift into the write buffer unless it holds a full block.
  // A block is aligned after its 512 samples, whatever the buffer held.
  integer buf_index;

  always @(posedge clk) begin
    for (buf_index = 0; buf_index < 2; buf_index = buf_index + 1) begin
      if (s2_valid_q && (wr_q == buf_index[0]) &&
          (!buf_full_q[buf_index] || (take && (head_q == buf_index[0])))) begin
        buf_data_q[buf_index] <= {buf_data_q[buf_index][CM_BLOCK_W-2:0], s2_bit_q};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy_q    <= 2'b00;
      buf_full_q    <= 2'b00;
      buf_last_q    <= 2'b00;
      buf_slot_q[0] <= {CM_SLOT_W{1'b0}};
      buf_slot_q[1] <= {CM_SLOT_W{1'b0}};
      buf_seq_q[0]  <= {CM_SEQ_W{1'b0}};
      buf_seq_q[1]  <= {CM_SEQ_W{1'b0}};
      head_q        <= 1'b0;
      wr_q          <= 1'b0;
    end else begin
      buf_busy_q <= busy_next;
      buf_full_q <= full_next;
      buf_last_q <= last_next;
      head_q     <= head_next;
      wr_q       <= wr_next;
      if (fill) begin
        buf_slot_q[wr_q] <= win_slot_q;
        buf_seq_q[wr_q]  <= seq;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_active_q   <= 1'b0;
      win_block1_q   <= 1'b0;
      win_b0_taken_q <= 1'b0;
      win_b0_buf_q   <= 1'b0;
      win_slot_q     <= {CM_SLOT_W{1'b0}};
      slot_busy_q    <= {CM_NSLOT{1'b0}};
      quar_q         <= {CM_NSLOT{1'b0}};
    end else begin
      if (rel_valid) begin
        slot_busy_q[rel_slot] <= 1'b0;
        quar_q[rel_slot]      <= 1'b0;
      end

      if (b0_take_now) win_b0_taken_q <= 1'b1;

      if (flush) begin
        quar_q[win_slot_q] <= 1'b1;
        win_active_q       <= 1'b0;
      end else if (discard) begin
        slot_busy_q[win_slot_q] <= 1'b0;
        win_active_q            <= 1'b0;
      end else if (block1_end) begin
        win_active_q <= 1'b0;
      end else if (block1_start) begin
        win_block1_q <= 1'b1;
      end else if (open_ok && !fail) begin
        win_active_q           <= 1'b1;
        win_block1_q           <= 1'b0;
        win_b0_taken_q         <= 1'b0;
        win_b0_buf_q           <= wr_q;
        win_slot_q             <= slot_pick;
        slot_busy_q[slot_pick] <= 1'b1;
      end
    end
  end

  // STATISTICS
  // Drops and quarantines are counted one cycle after the event, because
  // both hang on the conditioner's take, which arrives late in the cycle.
  reg [CM_WORD_W-1:0] samples_q;
  reg [CM_WORD_W-1:0] fails_q;
  reg [CM_WORD_W-1:0] drops_q;
  reg [CM_WORD_W-1:0] quars_q;
  reg                 drop_event_q;
  reg                 quar_event_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_q    <= {CM_WORD_W{1'b0}};
      fails_q      <= {CM_WORD_W{1'b0}};
      drops_q      <= {CM_WORD_W{1'b0}};
      quars_q      <= {CM_WORD_W{1'b0}};
      drop_event_q <= 1'b0;
      quar_event_q <= 1'b0;
    end else begin
      drop_event_q <= drop_event;
      quar_event_q <= quar_event;
      if (sample) samples_q <= samples_q + 1'b1;
      if (fail) fails_q <= fails_q + 1'b1;
      if (drop_event_q) drops_q <= drops_q + 1'b1;
      if (quar_event_q) quars_q <= quars_q + 1'b1;
    end
  end

  // OUTPUTS
  assign blk_valid     = buf_full_q[head_q];
  assign blk_last      = buf_last_q[head_q];
  assign blk_slot      = buf_slot_q[head_q];
  assign blk_seq       = buf_seq_q[head_q];
  assign blk_data      = buf_data_q[head_q];
  assign quar          = quar_q;
  assign state         = state_shown;
  assign state_change  = state_shown != shown_q;
  assign count_samples = samples_q;
  assign count_fails   = fails_q;
  assign count_drops   = drops_q;
  assign count_quars   = quars_q;

endmodule
