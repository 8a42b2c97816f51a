`timescale 1ns / 1ps

module tb_sfe;

  localparam int NSRC = 4;
  localparam int QUAR_LIMIT = 64;  // cycles from a failing sample to its quarantine
  localparam int STATE_LIMIT = 64;

  localparam bit [15:0] FN_HEALTH = 16'h0010;
  localparam bit [15:0] SRC_CTRL = 16'h4400;
  localparam bit [15:0] SRC_STATE = 16'h4404;
  localparam bit [15:0] SRC_EVENT = 16'h4408;
  localparam bit [15:0] SRC_STATS = 16'h4410;

  localparam int STARTUP = 0;
  localparam int HEALTHY = 1;
  localparam int DEGRADED = 2;
  localparam int FAILED = 3;

  localparam int W_OPEN = 0;
  localparam int W_CLEAN = 1;
  localparam int W_FAILED = 2;
  localparam int W_ABANDONED = 3;
  localparam int W_LOST = 4;  // not yet released at a reset

  // CLOCK AND RESET
  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;

  always #1.0415 clk = ~clk;

  // DUT
  logic [3:0] src_bit;
  logic [3:0] src_valid;
  logic [3:0] restart = '0;
  logic rb_valid = 0;
  logic rb_write = 0;
  logic [5:0] rb_func = 0;
  logic [15:0] rb_addr = 0;
  logic [31:0] rb_wdata = 0;
  logic [3:0] rb_be = 0;
  logic sfe_rb_hit;
  logic [31:0] sfe_rb_rdata;
  logic [3:0] blk_valid;
  logic [3:0] blk_last;
  logic [7:0] blk_slot;
  logic [31:0] blk_seq;
  logic [2047:0] blk_data;
  logic [3:0] take = '0;
  logic [15:0] quar;
  logic rel_valid = 0;
  logic [1:0] rel_src = 0;
  logic [1:0] rel_slot = 0;
  logic [7:0] src_state;
  logic health_event;

  cm_sfe dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .src_bit          (src_bit),
      .src_valid        (src_valid),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_func          (rb_func),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_be            (rb_be),
      .sfe_rb_hit       (sfe_rb_hit),
      .sfe_rb_rdata     (sfe_rb_rdata),
      .sfe_cnd_blk_valid(blk_valid),
      .sfe_cnd_blk_last (blk_last),
      .sfe_cnd_blk_slot (blk_slot),
      .sfe_cnd_blk_seq  (blk_seq),
      .sfe_cnd_blk_data (blk_data),
      .cnd_sfe_blk_take (take),
      .sfe_cnd_quar     (quar),
      .cnd_sfe_rel_valid(rel_valid),
      .cnd_sfe_rel_src  (rel_src),
      .cnd_sfe_rel_slot (rel_slot),
      .sfe_src_state    (src_state),
      .sfe_health_event (health_event)
  );

  // NOISE SOURCES
  cm_noise_src #(
      .SOURCE(0)
  ) noise0 (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart[0]),
      .src_bit(src_bit[0]),
      .src_valid(src_valid[0])
  );
  cm_noise_src #(
      .SOURCE(1)
  ) noise1 (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart[1]),
      .src_bit(src_bit[1]),
      .src_valid(src_valid[1])
  );
  cm_noise_src #(
      .SOURCE(2)
  ) noise2 (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart[2]),
      .src_bit(src_bit[2]),
      .src_valid(src_valid[2])
  );
  cm_noise_src #(
      .SOURCE(3)
  ) noise3 (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart[3]),
      .src_bit(src_bit[3]),
      .src_valid(src_valid[3])
  );

  function automatic logic [1023:0] model_window(int s, int unsigned index);
    case (s)
      0: return noise0.windows[index];
      1: return noise1.windows[index];
      2: return noise2.windows[index];
      default: return noise3.windows[index];
    endcase
  endfunction

  function automatic bit model_has(int s, int unsigned index);
    case (s)
      0: return noise0.windows.exists(index);
      1: return noise1.windows.exists(index);
      2: return noise2.windows.exists(index);
      default: return noise3.windows.exists(index);
    endcase
  endfunction

  task automatic set_valid(int s, int unsigned permille);
    case (s)
      0: noise0.valid_permille = permille;
      1: noise1.valid_permille = permille;
      2: noise2.valid_permille = permille;
      default: noise3.valid_permille = permille;
    endcase
  endtask

  task automatic set_bias(int s, int unsigned permille);
    case (s)
      0: noise0.one_permille = permille;
      1: noise1.one_permille = permille;
      2: noise2.one_permille = permille;
      default: noise3.one_permille = permille;
    endcase
  endtask

  task automatic set_stuck(int s, bit on, bit value);
    case (s)
      0: begin
        noise0.stuck_on = on;
        noise0.stuck_value = value;
      end
      1: begin
        noise1.stuck_on = on;
        noise1.stuck_value = value;
      end
      2: begin
        noise2.stuck_on = on;
        noise2.stuck_value = value;
      end
      default: begin
        noise3.stuck_on = on;
        noise3.stuck_value = value;
      end
    endcase
  endtask

  task automatic inject_burst(int s, int unsigned length, bit value);
    case (s)
      0: noise0.burst(length, value);
      1: noise1.burst(length, value);
      2: noise2.burst(length, value);
      default: noise3.burst(length, value);
    endcase
  endtask

  task automatic inject_window(int s, logic [1023:0] pattern);
    case (s)
      0: noise0.force_window(pattern);
      1: noise1.force_window(pattern);
      2: noise2.force_window(pattern);
      default: noise3.force_window(pattern);
    endcase
  endtask

  // BOUNDS FROM SCIPY
  int bound[string];
  int rct_cutoff;
  int apt_cutoff;

  task automatic read_bounds();
    string file_name = "health_bounds.txt";
    string name;
    int value;
    int fd;
    void'($value$plusargs("BOUNDS=%s", file_name));
    fd = $fopen(file_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file_name);
    while ($fscanf(fd, "%s %d", name, value) == 2) bound[name] = value;
    $fclose(fd);
    if (!bound.exists("rct_cutoff") || !bound.exists("apt_cutoff"))
      $fatal(1, "cutoffs missing in %s", file_name);
    rct_cutoff = bound["rct_cutoff"];
    apt_cutoff = bound["apt_cutoff"];
  endtask

  // REFERENCE HEALTH MODEL
  typedef struct {
    logic [1023:0] data;
    int n;
    int status;
    longint event_cycle;
    int model_index;
    bit matched;
  } window_t;

  window_t cand[NSRC][$];
  int cand_open[NSRC];  // index into cand, -1 when no window is collected
  int unsigned ref_windows[NSRC];  // complete windows, numbered as the model does
  int ref_pos[NSRC];
  bit ref_prev[NSRC];
  int ref_run[NSRC];
  bit ref_apt_value[NSRC];
  int ref_apt_count[NSRC];
  int ref_state[NSRC];
  int ref_qual[NSRC];
  longint ref_samples[NSRC];
  longint ref_fails[NSRC];
  bit ref_event[NSRC];
  longint ref_fail_cycle[NSRC];  // latest failing sample
  longint ref_fail_index[NSRC];  // its sample number
  int ref_clean[NSRC];
  int ref_lost[NSRC];  // healthy windows lost to a reset

  typedef struct {
    int state;
    longint cycle;
  } change_t;
  change_t expected_change[NSRC][$];
  int max_state_lag = 0;

  // fault onset, for the latency checks
  longint onset_cycle[NSRC];
  longint onset_index[NSRC];
  string onset_kind[NSRC];
  int latency_checks = 0;

  function automatic void ref_set_state(int s, int next_state, longint at_cycle);
    if (next_state != ref_state[s]) begin
      expected_change[s].push_back('{state: next_state, cycle: at_cycle});
      ref_event[s] = 1;
    end
    ref_state[s] = next_state;
  endfunction

  function automatic void ref_close_open(int s, longint at_cycle);
    if (cand_open[s] >= 0) begin
      cand[s][cand_open[s]].status = W_ABANDONED;
      cand[s][cand_open[s]].event_cycle = at_cycle;
      cand_open[s] = -1;
    end
  endfunction

  function automatic void ref_restart(int s, longint at_cycle);
    ref_close_open(s, at_cycle);
    ref_pos[s] = 0;
    ref_run[s] = 0;
    ref_apt_count[s] = 0;
    ref_qual[s] = 0;
    ref_set_state(s, STARTUP, at_cycle);
  endfunction

  function automatic void ref_reset();
    for (int s = 0; s < NSRC; s++) begin
      ref_close_open(s, cycle);

      // A reset empties the block buffers and the conditioner and clears
      // SRC_DROPS. A healthy window not yet released is lost and counted nowhere.
      for (int k = 0; k < cand[s].size(); k++)
      if (!cand[s][k].matched && cand[s][k].status != W_LOST) begin
        if (cand[s][k].status == W_CLEAN) begin
          ref_clean[s]--;
          ref_lost[s]++;
        end
        cand[s][k].status = W_LOST;
      end

      ref_pos[s] = 0;
      ref_run[s] = 0;
      ref_apt_count[s] = 0;
      ref_qual[s] = 0;
      ref_state[s] = STARTUP;
      ref_samples[s] = 0;
      ref_fails[s] = 0;
      ref_event[s] = 0;
      expected_change[s].delete();
    end
  endfunction

  function automatic void ref_sample(int s, bit value, longint at_cycle);
    bit fail = 0;
    int state_before = ref_state[s];

    // window bookkeeping before the state moves
    if (ref_pos[s] == 0 && state_before == HEALTHY) begin
      window_t w;
      w.data = '0;
      w.n = 0;
      w.status = W_OPEN;
      w.event_cycle = 0;
      w.model_index = -1;
      w.matched = 0;
      cand[s].push_back(w);
      cand_open[s] = cand[s].size() - 1;
    end

    // repetition count
    if (ref_run[s] > 0 && value == ref_prev[s]) begin
      if (ref_run[s] == rct_cutoff - 1) fail = 1;
      if (ref_run[s] < rct_cutoff) ref_run[s]++;
    end else ref_run[s] = 1;
    ref_prev[s] = value;

    // adaptive proportion
    if (ref_pos[s] == 0) begin
      ref_apt_value[s] = value;
      ref_apt_count[s] = 1;
    end else if (value == ref_apt_value[s]) begin
      if (ref_apt_count[s] == apt_cutoff - 1) fail = 1;
      if (ref_apt_count[s] < apt_cutoff) ref_apt_count[s]++;
    end

    ref_samples[s]++;
    if (fail) begin
      ref_fails[s]++;
      ref_fail_cycle[s] = at_cycle;
      ref_fail_index[s] = ref_samples[s];
      if (onset_kind[s] != "" && ref_samples[s] >= onset_index[s] && onset_index[s] > 0) begin
        longint latency = ref_samples[s] - onset_index[s] + 1;
        if (latency > bound[onset_kind[s]])
          $error(
              "source %0d: %s detected after %0d samples, bound %0d",
              s,
              onset_kind[s],
              latency,
              bound[onset_kind[s]]
          );
        $display("source %0d: %s detected after %0d samples (bound %0d)", s, onset_kind[s],
                 latency, bound[onset_kind[s]]);
        latency_checks++;
        onset_kind[s] = "";
      end
    end

    // window data
    if (cand_open[s] >= 0) begin
      int k = cand_open[s];
      cand[s][k].data[1023-cand[s][k].n] = value;
      cand[s][k].n++;
      if (fail) begin
        cand[s][k].status = W_FAILED;
        cand[s][k].event_cycle = at_cycle;
        cand_open[s] = -1;
      end
    end

    // state
    case (state_before)
      STARTUP, DEGRADED: begin
        if (fail) ref_set_state(s, FAILED, at_cycle);
        else if (ref_qual[s] == 4095) begin
          ref_qual[s] = 0;
          ref_set_state(s, HEALTHY, at_cycle);
        end else ref_qual[s]++;
      end
      HEALTHY:
      if (fail) begin
        ref_qual[s] = 0;
        ref_set_state(s, DEGRADED, at_cycle);
      end
      default: ;
    endcase

    ref_pos[s] = (ref_pos[s] + 1) % 1024;
    if (ref_pos[s] == 0) begin
      if (cand_open[s] >= 0) begin
        cand[s][cand_open[s]].status = W_CLEAN;
        cand[s][cand_open[s]].model_index = ref_windows[s];
        ref_clean[s]++;
        cand_open[s] = -1;
      end
      ref_windows[s]++;
    end
  endfunction

  // CONDITIONER SIDE
  typedef struct {
    logic [511:0] b0;
    longint b0_cycle;
    logic [511:0] b1;
    longint b1_cycle;
    longint b1_offer;
    longint quar_rise;
    int state;  // 0 free, 1 block 0 taken, 2 block 1 taken
    longint release_at;
    int ordinal;
  } slot_t;

  slot_t slots[NSRC][4];
  bit cnd_stall = 0;
  bit [3:0] cnd_skip = '0;
  bit hold_release = 0;
  int take_gap = 8;  // mean cycles between takes
  int compress = 140;  // cycles before a block 1 may follow its block 0
  int release_delay = 300;
  longint last_take = 0;

  int delivered_clean[NSRC];
  int delivered_flagged[NSRC];
  int take_count[NSRC];
  int match_by_take[NSRC][int];
  int blocks_taken = 0;
  int fd_delivered;

  function automatic bit older(logic [7:0] a, logic [7:0] b);
    return a != b && 8'(a - b) >= 8'd128;
  endfunction

  function automatic void check_window(int s, int slot);
    slot_t d = slots[s][slot];
    bit flagged = quar[4*s+slot];
    int found = -1;
    for (int k = 0; k < cand[s].size(); k++) begin
      if (!cand[s][k].matched && cand[s][k].n >= 512 && cand[s][k].data[1023:512] == d.b0) begin
        found = k;
        break;
      end
    end
    if (found < 0) begin
      $error("source %0d slot %0d: delivered block 0 matches no window of the source", s, slot);
      return;
    end
    cand[s][found].matched = 1;
    match_by_take[s][d.ordinal] = found;
    if (cand[s][found].status == W_LOST) begin
      $error("source %0d: window %0d from before the reset handed over after it", s, found);
      return;
    end
    if (!flagged) begin
      if (cand[s][found].status != W_CLEAN)
        $error(
            "source %0d: window %0d delivered without quarantine (status %0d)",
            s,
            found,
            cand[s][found].status
        );
      else if (cand[s][found].data[511:0] != d.b1)
        $error(
            "source %0d: block 1 of window %0d differs from the model",
            s,
            cand[s][found].model_index
        );
      else if (!model_has(
              s, cand[s][found].model_index
          ) || model_window(
              s, cand[s][found].model_index
          ) != cand[s][found].data)
        $error("source %0d: window %0d differs from the model log", s, cand[s][found].model_index);
      else begin
        delivered_clean[s]++;
        $fwrite(fd_delivered, "%0d %0d %0256h\n", s, cand[s][found].model_index, {d.b0, d.b1});
      end
    end else begin
      longint event_cycle = cand[s][found].event_cycle;
      delivered_flagged[s]++;
      if (cand[s][found].status != W_FAILED && cand[s][found].status != W_ABANDONED)
        $error("source %0d: healthy window quarantined (status %0d)", s, cand[s][found].status);
      else begin
        if (d.b0_cycle > event_cycle + QUAR_LIMIT)
          $error(
              "source %0d: block 0 handed over %0d cycles after its window failed",
              s,
              d.b0_cycle - event_cycle
          );
        if (d.quar_rise > event_cycle + QUAR_LIMIT && d.quar_rise > d.b0_cycle)
          $error(
              "source %0d: quarantine flag set %0d cycles after the failure",
              s,
              d.quar_rise - event_cycle
          );
        if (d.b1_offer > (event_cycle > d.b0_cycle ? event_cycle : d.b0_cycle) + QUAR_LIMIT)
          $error(
              "source %0d: block 1 of a quarantined window offered %0d cycles late",
              s,
              d.b1_offer - event_cycle
          );
      end
    end
  endfunction

  // decisions are driven mid-cycle from the outputs of this cycle
  always @(negedge clk) begin
    automatic int pick = -1;
    take <= '0;
    rel_valid <= 0;
    if (rst_n) begin
      if (!cnd_stall && ($urandom % take_gap) == 0) begin
        for (int s = 0; s < NSRC; s++) begin
          automatic int slot = blk_slot[2*s+:2];
          automatic bit eligible = blk_valid[s] && !cnd_skip[s];
          if (blk_last[s])
            eligible &= slots[s][slot].state == 1 && cycle >= slots[s][slot].b0_cycle + compress;
          else for (int k = 0; k < 4; k++) if (slots[s][k].state == 1) eligible = 0;
          if (eligible && (pick < 0 || older(blk_seq[8*s+:8], blk_seq[8*pick+:8]))) pick = s;
        end
        if (pick >= 0) take[pick] <= 1'b1;
      end
      if (!hold_release) begin
        automatic bit done = 0;
        for (int s = 0; s < NSRC; s++)
        for (int k = 0; k < 4; k++)
        if (!done && slots[s][k].state == 2 && cycle >= slots[s][k].release_at) begin
          rel_valid <= 1;
          rel_src   <= 2'(s);
          rel_slot  <= 2'(k);
          done = 1;
        end
      end
    end
  end

  logic [15:0] quar_last = '0;
  logic [1:0] state_seen[NSRC] = '{default: 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NSRC; s++) begin
        for (int k = 0; k < 4; k++) slots[s][k].state = 0;
        state_seen[s] = 0;
      end
      ref_reset();
    end else begin
      // reference: recover writes restart before this cycle's sample
      if (rb_valid && rb_write && rb_func == 0 && rb_addr == SRC_CTRL && rb_be[0])
        for (int s = 0; s < NSRC; s++) if (rb_wdata[s]) ref_restart(s, cycle);
      for (int s = 0; s < NSRC; s++) begin
        if (onset_kind[s] != "" && onset_index[s] == 0 && cycle >= onset_cycle[s] && src_valid[s])
          onset_index[s] = ref_samples[s] + 1;
        if (src_valid[s]) ref_sample(s, src_bit[s], cycle);
      end

      // block 1 offers and flag rises
      for (int s = 0; s < NSRC; s++) begin
        automatic int slot = blk_slot[2*s+:2];
        if (blk_valid[s] && blk_last[s] && slots[s][slot].state == 1 && slots[s][slot].b1_offer < 0)
          slots[s][slot].b1_offer = cycle;
        for (int k = 0; k < 4; k++)
        if (quar[4*s+k] && !quar_last[4*s+k]) slots[s][k].quar_rise = cycle;
      end
      quar_last <= quar;

      // takes
      for (int s = 0; s < NSRC; s++) begin
        if (take[s]) begin
          automatic int slot = blk_slot[2*s+:2];
          if (!blk_valid[s]) $error("bench took source %0d without valid", s);
          blocks_taken++;
          last_take = cycle;
          if (!blk_last[s]) begin
            if (slots[s][slot].state != 0)
              $error("source %0d: slot %0d reused before its release", s, slot);
            slots[s][slot].state = 1;
            slots[s][slot].b0 = blk_data[512*s+:512];
            slots[s][slot].b0_cycle = cycle;
            slots[s][slot].b1_offer = -1;
            slots[s][slot].ordinal = take_count[s]++;
            slots[s][slot].quar_rise = quar[4*s+slot] ? cycle : 0;
          end else begin
            if (slots[s][slot].state != 1)
              $error("source %0d: block 1 of slot %0d without its block 0", s, slot);
            slots[s][slot].state = 2;
            slots[s][slot].b1 = blk_data[512*s+:512];
            slots[s][slot].b1_cycle = cycle;
            slots[s][slot].release_at = cycle + release_delay + ($urandom % release_delay);
          end
        end
      end

      // releases
      if (rel_valid) begin
        if (slots[rel_src][rel_slot].state != 2) $error("bench released a slot it does not hold");
        check_window(rel_src, rel_slot);
        slots[rel_src][rel_slot].state = 0;
      end

      // state changes against the reference
      for (int s = 0; s < NSRC; s++) begin
        if (src_state[2*s+:2] != state_seen[s]) begin
          if (expected_change[s].size() == 0)
            $error("source %0d: unexpected state %0d", s, src_state[2*s+:2]);
          else begin
            automatic change_t c = expected_change[s].pop_front();
            if (c.state != src_state[2*s+:2])
              $error("source %0d: state %0d, reference expects %0d", s, src_state[2*s+:2], c.state);
            if (cycle - c.cycle > STATE_LIMIT)
              $error("source %0d: state change %0d cycles after its sample", s, cycle - c.cycle);
            if (cycle - c.cycle > max_state_lag) max_state_lag = cycle - c.cycle;
          end
        end
        state_seen[s] = src_state[2*s+:2];
        if (expected_change[s].size() != 0 && cycle - expected_change[s][0].cycle > STATE_LIMIT)
          $error(
              "source %0d: state change to %0d missing", s, expected_change[s].pop_front().state
          );
      end
    end
    cycle++;
  end


  // REGISTER ACCESS
  int reg_checks = 0;

  task automatic reg_access(input bit write, input int func, input logic [15:0] addr,
                            input logic [31:0] wdata, input logic [3:0] be, output bit hit,
                            output logic [31:0] rdata);
    rb_valid <= 1;
    rb_write <= write;
    rb_func <= 6'(func);
    rb_addr <= addr;
    rb_wdata <= wdata;
    rb_be <= be;
    @(negedge clk);
    rb_valid <= 0;
    rb_write <= 0;
    @(posedge clk);
    hit   = sfe_rb_hit;
    rdata = sfe_rb_rdata;
    @(negedge clk);
  endtask

  task automatic reg_expect(int func, logic [15:0] addr, bit exp_hit, logic [31:0] exp_data);
    bit hit;
    logic [31:0] rdata;
    reg_access(0, func, addr, 0, 0, hit, rdata);
    reg_checks++;
    if (hit !== exp_hit)
      $error("read f%0d 0x%04h: hit %0b, expected %0b", func, addr, hit, exp_hit);
    if (rdata !== exp_data)
      $error("read f%0d 0x%04h: 0x%08h, expected 0x%08h", func, addr, rdata, exp_data);
  endtask

  task automatic reg_write(int func, logic [15:0] addr, logic [31:0] wdata, logic [3:0] be,
                           bit exp_hit);
    bit hit;
    logic [31:0] rdata;
    reg_access(1, func, addr, wdata, be, hit, rdata);
    reg_checks++;
    if (hit !== exp_hit)
      $error("write f%0d 0x%04h: hit %0b, expected %0b", func, addr, hit, exp_hit);
    if (rdata !== 0) $error("write f%0d 0x%04h: read data 0x%08h on a write", func, addr, rdata);
  endtask

  function automatic logic [7:0] ref_states();
    logic [7:0] v;
    for (int s = 0; s < NSRC; s++) v[2*s+:2] = 2'(ref_state[s]);
    return v;
  endfunction

  // Recover source s: the model restarts its window count in the same cycle.
  task automatic recover(logic [3:0] sources);
    bit hit;
    logic [31:0] rdata;
    restart <= sources;
    rb_valid <= 1;
    rb_write <= 1;
    rb_func <= 0;
    rb_addr <= SRC_CTRL;
    rb_wdata <= {28'd0, sources};
    rb_be <= 4'h1;
    @(negedge clk);
    restart  <= '0;
    rb_valid <= 0;
    rb_write <= 0;
    @(posedge clk);
    if (!sfe_rb_hit) $error("SRC_CTRL write not hit");
    @(negedge clk);
  endtask

  // Sources quiet and the conditioner drained, so counters are final.
  task automatic settle();
    for (int s = 0; s < NSRC; s++) set_valid(s, 0);
    repeat (4) @(negedge clk);
    wait_cycles(4 * (compress + 2 * release_delay) + 200);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_state(int s, int state, int limit);
    int n = 0;
    while (src_state[2*s+:2] != state) begin
      @(negedge clk);
      if (++n > limit)
        $fatal(1, "source %0d did not reach state %0d in %0d cycles", s, state, limit);
    end
  endtask

  task automatic check_registers(bit exact_windows);
    logic [31:0] stats[NSRC][4];
    bit hit;
    for (int s = 0; s < NSRC; s++)
      for (int r = 0; r < 4; r++) begin
        logic [31:0] rdata;
        reg_access(0, 0, SRC_STATS + 16'(16 * s + 4 * r), 0, 0, hit, rdata);
        reg_checks++;
        if (!hit) $error("SRC_STATS %0d.%0d not hit", s, r);
        stats[s][r] = rdata;
      end
    for (int s = 0; s < NSRC; s++) begin
      if (stats[s][0] != 32'(ref_samples[s]))
        $error("source %0d: SRC_SAMPLES %0d, model gave %0d", s, stats[s][0], ref_samples[s]);
      if (stats[s][1] != 32'(ref_fails[s]))
        $error("source %0d: SRC_FAILS %0d, reference %0d", s, stats[s][1], ref_fails[s]);
      if (delivered_clean[s] > ref_clean[s])
        $error("source %0d: more windows than the reference", s);
      if (exact_windows) begin
        if (delivered_clean[s] + stats[s][2] != ref_clean[s])
          $error(
              "source %0d: %0d delivered + %0d dropped, reference %0d healthy windows",
              s,
              delivered_clean[s],
              stats[s][2],
              ref_clean[s]
          );
        if (stats[s][3] != 0)
          $error("source %0d: %0d windows quarantined without a fault", s, stats[s][3]);
      end else if (delivered_clean[s] + stats[s][2] < ref_clean[s])
        $error(
            "source %0d: %0d healthy windows neither delivered nor counted",
            s,
            ref_clean[s] - delivered_clean[s] - stats[s][2]
        );
      if (stats[s][3] < delivered_flagged[s])
        $error(
            "source %0d: SRC_QUARS %0d below %0d flagged windows",
            s,
            stats[s][3],
            delivered_flagged[s]
        );
      $display(
          "source %0d: samples %0d fails %0d drops %0d quars %0d, windows delivered %0d flagged %0d, reference healthy %0d",
          s, stats[s][0], stats[s][1], stats[s][2], stats[s][3], delivered_clean[s],
          delivered_flagged[s], ref_clean[s]);
    end
    reg_expect(0, SRC_STATE, 1, {24'd0, ref_states()});
    reg_expect(7, FN_HEALTH, 1, {24'd0, ref_states()});
    reg_expect(32, FN_HEALTH, 1, {24'd0, ref_states()});
  endtask

  task automatic check_events();
    logic [3:0] expected;
    for (int s = 0; s < NSRC; s++) expected[s] = ref_event[s];
    reg_expect(0, SRC_EVENT, 1, {28'd0, expected});
    reg_write(0, SRC_EVENT, 32'hF, 4'h0, 1);  // no byte enable: kept
    reg_expect(0, SRC_EVENT, 1, {28'd0, expected});
    reg_write(0, SRC_EVENT, 32'hF, 4'h1, 1);
    for (int s = 0; s < NSRC; s++) ref_event[s] = 0;
    reg_expect(0, SRC_EVENT, 1, 0);
  endtask

  task automatic check_decode();
    reg_expect(0, SRC_CTRL, 1, 0);
    reg_expect(0, 16'h440C, 0, 0);
    reg_expect(0, 16'h4450, 0, 0);
    reg_expect(0, 16'h0014, 0, 0);
    reg_expect(1, SRC_STATE, 0, 0);
    reg_expect(3, SRC_STATS, 0, 0);
    reg_expect(33, FN_HEALTH, 0, 0);
    reg_expect(63, FN_HEALTH, 0, 0);
    reg_write(0, SRC_STATS, 32'hFFFF_FFFF, 4'hF, 1);
    reg_write(5, FN_HEALTH, 32'hFFFF_FFFF, 4'hF, 1);
    reg_write(2, SRC_CTRL, 32'hF, 4'hF, 0);  // a VF cannot recover
  endtask

  // TESTS
  string test_name = "basic";
  int errors_before;

  function automatic logic [1023:0] apt_pattern(int ones);
    // first sample 1, ones spread so that no run reaches the RCT cutoff
    logic [1023:0] p = '1;
    int zeros = 1024 - ones;
    for (int k = 0; k < zeros; k++) p[1023-(1+(k*1022)/zeros)] = 1'b0;
    return p;
  endfunction

  task automatic start_fault(int s, string kind);
    onset_kind[s]  = kind;
    onset_index[s] = 0;
    onset_cycle[s] = cycle + 1;
  endtask

  task automatic run_basic();
    for (int s = 0; s < NSRC; s++) set_valid(s, 700 + 100 * s);
    wait_cycles(3);
    check_decode();
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);
    wait_cycles(9000);
    settle();
    check_registers(1);
    check_events();
    for (int s = 0; s < NSRC; s++)
      if (delivered_clean[s] < 5)
        $error("source %0d: only %0d windows delivered", s, delivered_clean[s]);
  endtask

  task automatic run_faults();
    for (int s = 0; s < NSRC; s++) set_valid(s, 900);
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);
    wait_cycles(1500);
    // stuck, burst, strong and moderate bias
    start_fault(0, "stuck");
    set_stuck(0, 1, 1);
    start_fault(1, "burst");
    inject_burst(1, 80, 1'b0);
    wait_cycles(700);
    start_fault(2, "bias900");
    set_bias(2, 900);
    start_fault(3, "bias800");
    set_bias(3, 800);
    wait_state(0, FAILED, 4000);
    wait_state(1, DEGRADED, 200);
    for (int s = 2; s < NSRC; s++) begin
      int n = 0;
      while (src_state[2*s+:2] == HEALTHY) begin
        @(negedge clk);
        if (++n > bound[s==2?"bias900" : "bias800"] * 2)
          $fatal(1, "source %0d: bias never detected", s);
      end
    end
    if (latency_checks != 4) $error("%0d of 4 detection latencies measured", latency_checks);
    // source 1 requalifies by itself
    wait_state(1, HEALTHY, 6000);
    // remove the faults, recover whatever failed
    set_stuck(0, 0, 0);
    set_bias(2, 500);
    set_bias(3, 500);
    wait_cycles(1200);
    recover(4'b1101);
    reg_expect(0, SRC_STATE, 1, {24'd0, ref_states()});
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 12000);
    wait_cycles(3000);
    settle();
    check_registers(0);
    check_events();
  endtask

  task automatic run_cutoffs();
    for (int s = 0; s < NSRC; s++) set_valid(s, s == 0 ? 1000 : 850);
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);
    // just under both cutoffs: no failure
    inject_burst(1, 1, 1'b1);
    inject_burst(1, rct_cutoff - 1, 1'b0);
    inject_burst(1, 1, 1'b1);
    inject_window(0, apt_pattern(apt_cutoff - 1));
    wait_cycles(2600);
    if (ref_fails[0] != 0 || ref_fails[1] != 0) $error("reference failed below the cutoffs");
    if (src_state[1:0] != HEALTHY || src_state[3:2] != HEALTHY) $error("failure below the cutoffs");
    // at the cutoffs
    inject_burst(1, 1, 1'b1);
    inject_burst(1, rct_cutoff, 1'b0);
    inject_burst(1, 1, 1'b1);
    inject_window(0, apt_pattern(apt_cutoff));
    wait_cycles(2600);
    if (ref_fails[0] != 1 || ref_fails[1] != 1)
      $error("reference fails %0d %0d at the cutoffs, expected 1 each", ref_fails[0], ref_fails[1]);
    if (src_state[1:0] != DEGRADED || src_state[3:2] != DEGRADED)
      $error("no failure at the cutoffs");
    for (int s = 0; s < 2; s++) wait_state(s, HEALTHY, 6000);
    wait_cycles(2000);
    settle();
    check_registers(0);
  endtask

  task automatic run_recover();
    int n;
    for (int s = 0; s < NSRC; s++) set_valid(s, 950);
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);

    // source 0: quarantined after block 0, then recover with the slot still held
    hold_release = 1;
    n = 0;
    while (!(ref_pos[0] > 520 && ref_pos[0] < 800 && cand_open[0] >= 0 &&
             (slots[0][0].state == 1 || slots[0][1].state == 1 || slots[0][2].state == 1 || slots[0][3].state == 1))) begin
      @(negedge clk);
      if (++n > 3000) $fatal(1, "no block 0 taken from source 0");
    end
    inject_burst(0, rct_cutoff + 5, 1'b1);
    wait_state(0, DEGRADED, 400);
    wait_cycles(QUAR_LIMIT);
    if (quar[3:0] == 0) $error("source 0: no quarantine flag after a failure past block 0");
    begin
      logic [3:0] flags = quar[3:0];
      recover(4'b0001);
      reg_expect(0, SRC_STATE, 1, {24'd0, ref_states()});
      wait_cycles(500);
      if ((quar[3:0] & flags) != flags)
        $error("recover cleared a quarantine flag of a handed-over window");
    end
    hold_release = 0;

    // source 1: recover in block 1 of a handed-over window
    n = 0;
    while (!(ref_pos[1] > 600 && ref_pos[1] < 900 && cand_open[1] >= 0 &&
             (slots[1][0].state == 1 || slots[1][1].state == 1 || slots[1][2].state == 1 || slots[1][3].state == 1))) begin
      @(negedge clk);
      if (++n > 20000) $fatal(1, "source 1 never mid block 1 with block 0 taken");
    end
    recover(4'b0010);
    reg_expect(0, SRC_STATE, 1, {24'd0, ref_states()});

    // source 2: recover with block 0 full but not taken
    cnd_skip[2] = 1;
    n = 0;
    while (!(ref_pos[2] > 600 && cand_open[2] >= 0)) begin
      @(negedge clk);
      if (++n > 20000) $fatal(1, "source 2 never in block 1");
    end
    recover(4'b0100);
    wait_cycles(4);
    if (blk_valid[2] && !blk_last[2]) $error("source 2: block 0 still offered after recover");
    cnd_skip[2] = 0;

    // source 3: recover while FAILED
    set_stuck(3, 1, 0);
    wait_state(3, FAILED, 8000);
    set_stuck(3, 0, 0);
    recover(4'b1000);
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 12000);
    wait_cycles(2500);
    settle();
    check_registers(0);
    check_events();
  endtask

  // A stuck run fails at its 61st sample. The write follows the failing
  // sample by lead cycles, so the failure reaches the state in the cycles
  // before the recover does.
  task automatic fail_then_recover(int s, int lead);
    longint fails = ref_fails[s];
    int n = 0;
    set_stuck(s, 1, 1);
    while (ref_fails[s] == fails) begin
      @(negedge clk);
      if (++n > 200) $fatal(1, "source %0d: no failure from a stuck run", s);
    end
    set_stuck(s, 0, 0);
    repeat (lead - 1) @(negedge clk);
    recover(4'(1 << s));
    wait_cycles(8);
    if (expected_change[s].size() != 0)
      $error("source %0d: %0d state changes not shown after the recover", s,
             expected_change[s].size());
    reg_expect(0, SRC_STATE, 1, {24'd0, ref_states()});
  endtask

  task automatic run_fail_recover();
    for (int s = 0; s < NSRC; s++) set_valid(s, 1000);
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);
    wait_cycles(300);

    // HEALTHY to DEGRADED, two cycles and one cycle before the write
    fail_then_recover(0, 2);
    fail_then_recover(1, 1);

    // DEGRADED to FAILED, one and two cycles before the write
    for (int s = 2; s < NSRC; s++) begin
      inject_burst(s, rct_cutoff + 2, 1'b0);
      wait_state(s, DEGRADED, 400);
      wait_cycles(100);
    end
    fail_then_recover(2, 1);
    fail_then_recover(3, 2);

    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 12000);
    wait_cycles(2500);
    settle();
    check_registers(0);
    check_events();
  endtask

  task automatic run_full();
    for (int s = 0; s < NSRC; s++) set_valid(s, 1000);
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);
    // no takes at all, then takes without releases
    cnd_stall = 1;
    wait_cycles(5000);
    cnd_stall = 0;
    hold_release = 1;
    wait_cycles(8000);
    hold_release = 0;
    wait_cycles(4000);
    settle();
    check_registers(1);
    for (int s = 0; s < NSRC; s++) begin
      logic [31:0] drops;
      bit hit;
      reg_access(0, 0, SRC_STATS + 16'(16 * s + 8), 0, 0, hit, drops);
      if (drops < 4)
        $error("source %0d: only %0d windows dropped while the conditioner stalled", s, drops);
    end
  endtask

  task automatic run_reset();
    for (int s = 0; s < NSRC; s++) set_valid(s, 900);
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);
    wait_cycles(2000 + $urandom % 700);
    // reset in mid-traffic, then read in the first cycle after it
    rst_n <= 0;
    wait_cycles(3);
    rst_n <= 1;
    reg_expect(0, SRC_STATE, 1, 0);
    reg_expect(0, SRC_STATS, 1, 0);
    if (blk_valid != 0 || quar != 0) $error("block or flag left after reset");
    for (int s = 0; s < NSRC; s++) wait_state(s, HEALTHY, 8000);
    wait_cycles(4000);
    settle();
    check_registers(1);
    check_events();
  endtask

  initial begin
    errors_before = 0;
    void'($value$plusargs("TEST=%s", test_name));
    read_bounds();
    fd_delivered = $fopen("delivered.log", "w");
    for (int s = 0; s < NSRC; s++) begin
      cand_open[s]  = -1;
      take_count[s] = 0;
      onset_kind[s] = "";
    end
    ref_reset();
    for (int s = 0; s < NSRC; s++) set_valid(s, 0);
    repeat (5) @(negedge clk);
    rst_n <= 1;
    case (test_name)
      "basic": run_basic();
      "faults": run_faults();
      "cutoffs": run_cutoffs();
      "recover": run_recover();
      "fail_recover": run_fail_recover();
      "full": run_full();
      "reset": run_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    for (int s = 0; s < NSRC; s++) begin
      automatic int previous = -1;
      for (int k = 0; k < take_count[s]; k++) begin
        if (match_by_take[s].exists(k)) begin
          if (match_by_take[s][k] <= previous)
            $error("source %0d: windows handed over out of order", s);
          previous = match_by_take[s][k];
        end
      end
    end
    $fclose(fd_delivered);
    $display(
        "SUMMARY test %s: %0d cycles, %0d blocks taken, %0d register checks, %0d latency checks, state lag up to %0d cycles",
        test_name, cycle, blocks_taken, reg_checks, latency_checks, max_state_lag);
    for (int s = 0; s < NSRC; s++)
    $display(
        "SUMMARY source %0d: %0d windows matched the model, %0d quarantined windows dropped, %0d healthy windows lost to a reset",
        s,
        delivered_clean[s],
        delivered_flagged[s],
        ref_lost[s]
    );
    $finish;
  end

  // WATCHDOG
  initial begin
    automatic longint limit = 400000;
    void'($value$plusargs("MAX_CYCLES=%d", limit));
    wait (cycle > limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

endmodule
