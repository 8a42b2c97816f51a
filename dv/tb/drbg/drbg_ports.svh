localparam int FLR_BOUND = 64;
localparam int READY_BOUND = 2000;
localparam int REG_READY_BOUND = 4;

// PORT MONITOR
// Every transfer is sampled at the edge that ends its cycle and handed to
// the model in a fixed order, and logged for the data check.
int         epoch = 0;
bit         in_reset = 0;
longint     release_cycle = -1;
bit         kat_expect_pass = 1;
bit         selftest_window = 1;
bit         first_ready_seen;
longint     first_ready_cycle;
longint     first_cmd_cycle;
bit         reg_ready_seen;
longint     reg_ready_cycle;
bit         cmd_open;
bit [127:0] cmd_first;
int         cmd_beats;
bit [383:0] cmd_str;
bit         rsp_pending;  // a beat is on the port, not yet taken
longint     rsp_presented;
int         cmd_low_run;
logic [32:0] flr_req_q;
logic [32:0] flr_done_q;
longint     flr_rise_cycle[NF];
longint     flr_bound_start[NF];
bit         flr_ready_low[NF];
longint     flr_worst = 0;
int         flr_count = 0;
int         err_events = 0;
longint     last_close_cycle;
longint     last_rsp_first_cycle;
longint     rsp_first_cycle;
int         rsp_count_by_inst[NF];
longint     rsp_done_total = 0;

// Fairness record: responses completed by every instance so far
longint     fair_prev_last[NF];
int         fair_worst = 0;
bit         fair_on = 0;

initial begin
  port_fd = $fopen("drbg_port.log", "w");
  for (int f = 0; f < NF; f++) begin
    flr_rise_cycle[f] = -1;
    fair_prev_last[f] = -1;
  end
end

always @(posedge clk) begin
  longint now;
  now = vif.cycle;
  if (vif.rst_n !== 1'b1) begin
    if (!in_reset) begin
      epoch++;
      model.now = now;
      model.reset();
      $fwrite(port_fd, "RESET %0d %0d\n", epoch, now);
    end
    in_reset = 1;
    cmd_open = 0;
    rsp_pending = 0;
    cmd_low_run = 0;
    selftest_window = 1;
    first_ready_seen = 0;
    reg_ready_seen = 0;
    flr_req_q = vif.flr_req;
    flr_done_q = '0;
  end else begin
    if (in_reset) release_cycle = now;
    in_reset = 0;
    model.tick(now);

    // Start-up bounds
    if (!reg_ready_seen && vif.reg_ready) begin
      reg_ready_seen  = 1;
      reg_ready_cycle = now;
      check(now - release_cycle <= REG_READY_BOUND, $sformatf(
            "reg_ready rose %0d cycles after the release of rst_n", now - release_cycle));
    end
    if (!first_ready_seen && vif.cmd_ready) begin
      first_ready_seen  = 1;
      first_ready_cycle = now;
      selftest_window   = 0;
      check(now - release_cycle <= READY_BOUND, $sformatf(
            "cmd_ready rose %0d cycles after the release of rst_n", now - release_cycle));
      check(vif.kat_fail === !kat_expect_pass, $sformatf(
            "kat_fail %b after the self-test, expected %b", vif.kat_fail, !kat_expect_pass));
      model.selftest_done(kat_expect_pass);
    end
    if (!first_ready_seen && now - release_cycle == READY_BOUND + 1)
      check(0, "cmd_ready still low 2000 cycles after the release of rst_n");

    // FLR edges
    for (int f = 0; f < NF; f++) begin
      if (vif.flr_req[f] && !flr_req_q[f]) begin
        model.flr_req_rise(f);
        flr_rise_cycle[f]  = now;
        flr_bound_start[f] = now;
        flr_ready_low[f]   = 0;
        $fwrite(port_fd, "FLR %0d %0d %0d req_rise\n", epoch, now, f);
      end
      if (!vif.flr_req[f] && flr_req_q[f]) begin
        model.flr_req_fall(f);
        $fwrite(port_fd, "FLR %0d %0d %0d req_fall\n", epoch, now, f);
      end
      if (vif.flr_req[f] && !vif.flr_done[f] && !vif.rsp_ready) flr_ready_low[f] = 1;
      if (vif.flr_done[f] && !flr_done_q[f]) begin
        longint latency;
        latency = now - flr_bound_start[f];
        model.flr_done_rise(f);
        flr_count++;
        $fwrite(port_fd, "FLR %0d %0d %0d done_rise\n", epoch, now, f);
        if (!flr_ready_low[f]) begin
          if (latency > flr_worst) flr_worst = latency;
          check(latency <= FLR_BOUND, $sformatf(
                "flr_done[%0d] %0d cycles after flr_req or the ABORTED beat", f, latency));
        end
      end
      if (!vif.flr_done[f] && flr_done_q[f]) begin
        model.flr_done_fall(f);
        $fwrite(port_fd, "FLR %0d %0d %0d done_fall\n", epoch, now, f);
      end
    end
    flr_req_q  = vif.flr_req;
    flr_done_q = vif.flr_done;

    // Registers
    if (vif.reg_valid && vif.reg_ready && vif.reg_write) begin
      model.reg_write(vif.reg_addr, vif.reg_wdata);
      $fwrite(port_fd, "W %0d %0d %h %h\n", epoch, now, vif.reg_addr, vif.reg_wdata);
    end

    // Seeds
    if (vif.seed_req_valid && vif.seed_req_ready)
      model.seed_request(vif.seed_req_instance, vif.seed_req_gen);
    if (vif.seed_rsp_valid && vif.seed_rsp_ready)
      model.seed_beat(vif.seed_rsp_instance, vif.seed_rsp_gen, vif.seed_rsp_last,
                      vif.seed_rsp_status);

    // Commands
    if (vif.cmd_valid && vif.cmd_ready) begin
      if (first_cmd_cycle < 0) first_cmd_cycle = now;
      if (!cmd_open && !vif.cmd_sop) begin
        model.count(CM_DRBG_S_DROPPED, 1, 1);
        $fwrite(port_fd, "D %0d %0d\n", epoch, now);
      end else begin
        if (!cmd_open) begin
          cmd_open  = 1;
          cmd_first = vif.cmd_data;
          cmd_beats = 0;
          cmd_str   = '0;
        end else if (cmd_beats <= 3) cmd_str[383-128*(cmd_beats-1)-:128] = vif.cmd_data;
        cmd_beats++;
        if (vif.cmd_eop) begin
          cm_drbg_cmd c;
          c = new(0, now, cmd_first, cmd_beats);
          cmd_open = 0;
          last_close_cycle = now;
          model.cmd_close(c);
          $fwrite(port_fd, "C %0d %0d %h %0d %h\n", epoch, now, cmd_first, cmd_beats, cmd_str);
        end
      end
    end
    if (!vif.cmd_ready && !selftest_window && model.refusals.size() < CM_DRBG_REFUSALS - 1)
      cmd_low_run++;
    else cmd_low_run = 0;
    check(cmd_low_run <= 4, "cmd_ready low for 5 cycles with the refusal queue not full");

    // Responses
    if (vif.rsp_valid && !rsp_pending) begin
      rsp_pending   = 1;
      rsp_presented = now;
    end
    if (vif.rsp_valid && vif.rsp_ready) begin
      int f;
      f = vif.rsp_instance;
      if (!model.rsp_open) rsp_first_cycle = now;
      if (f < NF && vif.rsp_status == CM_DRBG_ST_ABORTED && vif.flr_req[f]) begin
        flr_bound_start[f] = now;
        flr_ready_low[f]   = 0;
      end
      model.rsp_beat(vif.rsp_instance, vif.rsp_tag, vif.rsp_last, vif.rsp_status,
                     vif.rsp_data, rsp_presented);
      $fwrite(port_fd, "R %0d %0d %0d %0d %0d %0d %h\n", epoch, now, vif.rsp_instance,
              vif.rsp_tag, vif.rsp_last, vif.rsp_status, vif.rsp_data);
      if (vif.rsp_last) begin
        rsp_done_total++;
        if (f < NF) fair_response(f, now);
      end
      rsp_pending = 0;
    end

    // Error events
    if (vif.err_valid) begin
      err_events++;
      model.err_event(vif.err_instance, vif.err_cause);
      $fwrite(port_fd, "ERR %0d %0d %0d %0d\n", epoch, now, vif.err_instance, vif.err_cause);
    end
  end
end

initial first_cmd_cycle = -1;

// Responses of other instances completed between two responses of one
// instance: after the last beat of the one before, ahead of the first beat
// of the next
longint done_at[$];

function automatic void fair_response(int f, longint now);
  int others;
  if (!fair_on) return;
  if (fair_prev_last[f] >= 0) begin
    others = 0;
    for (int k = done_at.size() - 1; k >= 0 && done_at[k] > fair_prev_last[f]; k--)
      if (done_at[k] < rsp_first_cycle) others++;
    if (others > fair_worst) fair_worst = others;
  end
  fair_prev_last[f] = now;
  done_at.push_back(now);
  if (done_at.size() > 4096) void'(done_at.pop_front());
endfunction

// DRIVERS
bit     cmd_lock;
bit     reg_lock;
int     rsp_ready_pct = 100;
bit     rsp_hold;  // rsp_ready low until cleared
int     cmd_gap_pct = 0;
int     tag_next[64];

always @(posedge clk) begin
  if (rsp_hold) vif.rsp_ready <= 1'b0;
  else vif.rsp_ready <= $urandom_range(99) < rsp_ready_pct;
end

task automatic idle_ports();
  vif.cmd_valid <= 1'b0;
  vif.cmd_sop   <= 1'b0;
  vif.cmd_eop   <= 1'b0;
  vif.cmd_data  <= '0;
  vif.reg_valid <= 1'b0;
  vif.reg_write <= 1'b0;
  vif.reg_addr  <= '0;
  vif.reg_wdata <= '0;
endtask

task automatic apply_reset(int cycles);
  vif.rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  vif.rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic wait_cmd_ready();
  while (!first_ready_seen) @(posedge clk);
endtask

function automatic bit [127:0] first_beat(int op, int inst, int tag, int count, bit pr,
                                          bit has_str);
  bit [127:0] b = '0;
  b[2:0]   = op;
  b[13:8]  = inst;
  b[23:16] = tag;
  b[40:32] = count;
  b[48]    = pr;
  b[49]    = has_str;
  return b;
endfunction

function automatic int take_tag(int inst6);
  int t = tag_next[inst6];
  tag_next[inst6] = (t + 1) % 256;
  return t;
endfunction

// Beats with their own sop and eop, for well-formed and malformed commands
task automatic send_beats(bit [127:0] data[$], bit sop[$], bit eop[$]);
  while (cmd_lock) @(posedge clk);
  cmd_lock = 1;
  foreach (data[k]) begin
    while (cmd_gap_pct != 0 && $urandom_range(99) < cmd_gap_pct) begin
      vif.cmd_valid <= 1'b0;
      @(posedge clk);
    end
    vif.cmd_valid <= 1'b1;
    vif.cmd_sop   <= sop[k];
    vif.cmd_eop   <= eop[k];
    vif.cmd_data  <= data[k];
    @(posedge clk);
    while (!vif.cmd_ready) @(posedge clk);
  end
  vif.cmd_valid <= 1'b0;
  vif.cmd_sop   <= 1'b0;
  vif.cmd_eop   <= 1'b0;

  // The monitor has taken the close by the falling edge
  @(negedge clk);
  cmd_lock = 0;
endtask

function automatic bit [383:0] random_string();
  bit [383:0] s;
  for (int w = 0; w < 12; w++) s[32*w+:32] = $urandom();
  return s;
endfunction

// One well-formed command; returns its tag
task automatic issue(int op, int inst, int count = 1, bit pr = 0, bit has_str = 0,
                     output int tag);
  bit [127:0] data[$];
  bit sop[$];
  bit eop[$];
  bit [383:0] s = random_string();
  tag = take_tag(inst);
  data.push_back(first_beat(op, inst, tag, count, pr, has_str));
  if (has_str) for (int k = 0; k < 3; k++) data.push_back(s[383-128*k-:128]);
  foreach (data[k]) begin
    sop.push_back(k == 0);
    eop.push_back(k == data.size() - 1);
  end
  send_beats(data, sop, eop);
endtask

task automatic cmd(int op, int inst, int count = 1, bit pr = 0, bit has_str = 0);
  int tag;
  issue(op, inst, count, pr, has_str, tag);
endtask

// Register port
task automatic reg_write(bit [9:0] addr, bit [31:0] data);
  while (reg_lock) @(posedge clk);
  reg_lock = 1;
  vif.reg_valid <= 1'b1;
  vif.reg_write <= 1'b1;
  vif.reg_addr  <= addr;
  vif.reg_wdata <= data;
  @(posedge clk);
  while (!vif.reg_ready) @(posedge clk);
  vif.reg_valid <= 1'b0;
  vif.reg_write <= 1'b0;
  @(negedge clk);
  reg_lock = 0;
endtask

task automatic reg_read(bit [9:0] addr, output bit [31:0] data);
  while (reg_lock) @(posedge clk);
  reg_lock = 1;
  vif.reg_valid <= 1'b1;
  vif.reg_write <= 1'b0;
  vif.reg_addr  <= addr;
  @(posedge clk);
  while (!vif.reg_ready) @(posedge clk);
  vif.reg_valid <= 1'b0;
  @(posedge clk);
  check(vif.reg_rvalid === 1'b1, $sformatf("no reg_rvalid one cycle after the read of %h", addr));
  data = vif.reg_rdata;
  reg_lock = 0;
endtask

// A register read judged against the model
task automatic reg_check(bit [9:0] addr, string name);
  bit [31:0] value;
  bit [31:0] mask;
  longint lo, hi;
  reg_read(addr, value);
  model.reg_expect(addr, mask, lo, hi);
  check((value & mask) >= lo && (value & mask) <= hi, $sformatf(
        "%s (%h) reads %0d (%h), expected %0d to %0d", name, addr, value, value, lo, hi));
endtask
