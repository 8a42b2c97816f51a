// COMMON
// The last read finds the pool empty and waits for its deadline
task automatic drain_by_reads(int f);
  cm_req r;
  do begin
    guest[f].window_read(CM_RD_MAX_DW, r);
    wait_done(r, 4000);
  end while (r.header_dw[7:0] > 0);
endtask

task automatic held_reads(int f, int count, ref cm_req reads[$]);
  cm_req r;
  for (int i = 0; i < count; i++) begin
    guest[f].window_read(CM_RD_MAX_DW, r);
    reads.push_back(r);
  end
  foreach (reads[i]) while (reads[i].arrival == 0 && !reads[i].dropped) @(posedge clk);
endtask

// Reads of the reset function open at flr_req: each answered before flr_done,
// empty with the reset flag unless its words were taken before the FLR
task automatic check_flr_reads(bit open[$], string what, output int reset_count);
  reset_count = 0;
  check(open_at_done == 0, $sformatf(
        "%s: %0d reads of the reset function unanswered at flr_done", what, open_at_done));
  foreach (flr_reads[i]) begin
    bit [31:0] h = flr_reads[i].header_dw;
    if (!open[i]) continue;
    if (h[CM_EH_RESET]) begin
      reset_count++;
      check(h[7:0] == 0 && !h[CM_EH_BUSY], $sformatf(
            "%s: read %0d header %h, expected empty with the reset flag", what, i, h));
    end else
      check(h[7:0] > 0 && !h[CM_EH_BUSY], $sformatf(
            "%s: read %0d header %h, neither reset nor served", what, i, h));
  end
endtask

function automatic int count_set(bit flags[$]);
  int count = 0;
  foreach (flags[i]) count += flags[i];
  return count;
endfunction

// The first register access after flr_done sees an empty pool
task automatic first_level_after(int f, string what);
  bit [31:0] value;
  read_reg(f, CM_FN_LEVEL, value);
  check(value == 0, $sformatf(
        "%s: FN_LEVEL of function %0d reads %0d after flr_done", what, f, value));
endtask

// REC_FLR_STEPS
task automatic test_flr_steps();
  int f = 5;
  int ring_vfs[] = '{2, 3, 5, 7};
  int readers[] = '{4, 6, 8};
  cm_req reads[$];
  bit open[$];
  bit [31:0] value;
  longint latency;
  int reset_count;
  boot(16'h0100);
  random_backpressure();
  for (int g = 1; g <= CM_NVF; g++) vif.msix_en[g] = 1'b1;
  wait_healthy(SRC_ALL, 20000);
  write_reg(0, CM_HRT_CFG + 16'(4 * f), 32'd4);

  // RINGS, READERS AND REGISTER TRAFFIC
  // The reset VF masks its threshold vector so that its events stay pending
  foreach (ring_vfs[i]) start_ring(ring_vfs[i], 7, 2, ring_vfs[i] == f);
  foreach (readers[i]) start_reading(readers[i]);
  traffic_on = 1;
  fork
    register_loop(2, 300);
    register_loop(8, 300);
  join_none
  wait_entries(f, 12, 80000, "flr_steps");
  while (!host.msix[f].pending[0] && vif.cycle < 200000) @(posedge clk);
  read_reg(f, CM_PBA_LO, value);
  check(value[0], $sformatf("flr_steps: PBA of VF %0d reads %h before the FLR", f, value));
  read_reg(f, CM_RING_ENTRIES, value);
  check(value > 0, "flr_steps: RING_ENTRIES zero before the FLR");

  // ENTRIES QUEUED AND HELD READS
  // Posted credits stop coming back, so the ring's entries queue inside the
  // block and its pool rises to the cap of 4 blocks. Register reads would
  // wait behind the queued writes, so none is made until the FLR. Weight 1
  // against the saturating readers then keeps refill rare, so the last
  // reads wait.
  ring[f].running = 0;
  write_reg(0, CM_POOL_CFG + 16'(4 * f), (32'd4 << CM_POOL_CFG_CAP_LO) | 32'd8);
  foreach (readers[i]) set_weight(readers[i], 1);
  hold_posted(vif.cycle + 20000);
  repeat (3000) @(posedge clk);
  write_reg(0, CM_POOL_CFG + 16'(4 * f), (32'd4 << CM_POOL_CFG_CAP_LO) | 32'd1);
  foreach (readers[i]) set_weight(readers[i], 8);
  held_reads(f, 4, reads);
  repeat (30) @(posedge clk);
  flr_reads = reads;
  foreach (reads[i]) open.push_back(!reads[i].done);

  // FLR
  fork
    flr(f, latency);
    begin
      repeat (20) @(posedge clk);
      send_during_reset(f);
    end
    begin
      repeat (50) @(posedge clk);
      release_posted();
    end
  join
  first_level_after(f, "flr_steps");
  check_flr_reads(open, "flr_steps", reset_count);
  check(reset_count > 0, "flr_steps: no held read completed with the reset flag");
  $display(
      "flr_steps: VF %0d flr_done after %0d cycles, %0d of %0d reads open, %0d reset, %0d nonzero pool words at flr_req",
      f, latency, count_set(open), reads.size(), reset_count, dirty_at_req);
  repeat (host.grace) @(posedge clk);
  no_posted_since(f, f, flr_done_at[f], "flr_steps");
  $display("flr_steps: %0d entries of the old ring arrived between flr_req and flr_done",
           entries_since(f, flr_start_at[f]));
  expect_reset_state(f, "flr_steps");
  set_weight(f, 8);
  foreach (readers[i]) reading[readers[i]] = 0;

  // The ring runs again once programmed
  start_ring(f, 6, 3);
  wait_entries(f, 8, 40000, "flr_steps after the FLR");
  quiesce(40000);
endtask

// REC_FLR_STEPS_PF
task automatic stop_all();
  foreach (reading[g]) reading[g] = 0;
  foreach (ring[g]) if (ring[g] != null) ring[g].running = 0;
endtask

task automatic no_posted_since(int first, int last, longint cycle, string what);
  for (int g = first; g <= last; g++) begin
    int late = posted_since(g, cycle);
    check(late == 0, $sformatf(
          "%s: %0d posted TLPs of function %0d at or after cycle %0d", what, late, g, cycle));
  end
endtask

task automatic test_flr_steps_pf();
  cm_req reads[$];
  bit open[$];
  bit [31:0] value;
  longint latency;
  longint start;
  longint busy_cycles;
  int reset_count;
  boot(16'h0200);
  random_backpressure();
  for (int g = 1; g <= CM_NVF; g++) vif.msix_en[g] = 1'b1;
  wait_healthy(SRC_ALL, 20000);
  write_reg(0, CM_POOL_CFG + 4 * 5, 32'h0305);
  write_reg(0, CM_HRT_CFG + 4 * 3, 32'h5);

  // PF FLR WITH TWELVE RINGS RUNNING
  for (int g = 1; g <= 12; g++) start_ring(g, 6 + g % 3, 2 + g % 4);
  for (int g = 13; g <= 16; g++) start_reading(g);
  for (int g = 1; g <= 12; g++) wait_entries(g, 4, 120000, "flr_steps_pf");
  stop_all();
  held_reads(14, 2, reads);
  flr_reads = reads;
  foreach (reads[i]) open.push_back(!reads[i].done);
  fork
    flr(0, latency);
    begin
      repeat (20) @(posedge clk);
      send_during_reset(1);
      send_during_reset(12);
    end
  join
  check_flr_reads(open, "flr_steps_pf", reset_count);
  $display("flr_steps_pf: PF flr_done after %0d cycles, %0d reads open, %0d reset", latency,
           count_set(open), reset_count);
  repeat (host.grace) @(posedge clk);
  no_posted_since(0, CM_NVF, flr_done_at[0], "flr_steps_pf");
  wait_idle(4000);
  for (int g = 1; g <= 12; g += 5) first_level_after(g, "flr_steps_pf");
  expect_reset_state(0, "flr_steps_pf");
  expect_reset_state(1, "flr_steps_pf");
  expect_reset_state(12, "flr_steps_pf");
  read_reg(0, CM_POOL_CFG + 4 * 5, value);
  check(value == 32'h4008, $sformatf("flr_steps_pf: POOL_CFG(5) reads %h after the PF FLR", value));
  read_reg(0, CM_HRT_CFG + 4 * 3, value);
  check(value == 32'h2, $sformatf("flr_steps_pf: HRT_CFG(3) reads %h after the PF FLR", value));

  // VF ENABLE FALLING WITH THE RINGS RUNNING AGAIN
  // The model keeps the VFs' requester IDs until the resets end, because
  // writes queued before the fall still leave under them
  for (int g = 1; g <= 12; g++) start_ring(g, 6 + g % 2, 3);
  for (int g = 1; g <= 12; g++) wait_entries(g, 4, 120000, "flr_steps_pf after the PF FLR");
  stop_all();
  cut_pools(1, CM_NVF);
  for (int g = 1; g <= CM_NVF; g++) ref_model.flr_begin(g);
  vif.vf_enable <= 1'b0;
  @(posedge clk);
  start = vif.cycle;
  busy_cycles = -1;
  while (vif.cycle < start + 8000) begin
    read_own(0, CM_GLB_VF, value);
    check(value[CM_GLB_VF_ENABLE] == 0 && value[5:0] == CM_NVF, $sformatf(
          "flr_steps_pf: GLB_VF reads %h after VF Enable fell", value));
    if (!value[CM_GLB_VF_FLR_BUSY]) begin
      busy_cycles = vif.cycle - start;
      break;
    end
  end
  ref_model.vf_enable = 0;
  check(busy_cycles >= 0 && busy_cycles <= 4000, $sformatf(
        "flr_steps_pf: GLB_VF bit 9 clear %0d cycles after VF Enable fell", busy_cycles));
  for (int g = 1; g <= CM_NVF; g++) begin
    int dirty = pool_nonzero(g);
    check(dirty == 0, $sformatf(
          "flr_steps_pf: pool of VF %0d holds %0d nonzero words after VF Enable fell", g, dirty));
  end
  $display("flr_steps_pf: VF resets done %0d cycles after VF Enable fell", busy_cycles);
  repeat (host.grace) @(posedge clk);
  no_posted_since(1, CM_NVF, start + busy_cycles, "flr_steps_pf, VF Enable");
  wait_idle(4000);
  vif.vf_enable <= 1'b1;
  ref_model.vf_enable = 1;
  for (int g = 1; g <= CM_NVF; g++) ref_model.flr_end(g);
  repeat (60) @(posedge clk);
  expect_reset_state(4, "flr_steps_pf, VF Enable");
  start_ring(4, 6, 2);
  wait_entries(4, 8, 40000, "flr_steps_pf after VF Enable returned");
  quiesce(40000);
endtask

// REC_FLR_REFILL
// Each round resumes the sources with pools empty, so that held reads of both
// VFs wait on the first refills, and starts the FLR at a different offset
task automatic test_flr_refill();
  int a = 9;
  int b = 10;
  int rounds = 6;
  int racing_reads = 0;
  longint latency;
  boot(16'h0300);
  random_backpressure();
  vif.msix_en[a] = 1'b1;
  wait_healthy(SRC_ALL, 20000);

  for (int round = 0; round < rounds; round++) begin
    cm_req reads[$];
    cm_req others[$];
    bit open[$];
    bit waiting[$];
    int reset_count;
    int offset = 100 + round * 300 + $urandom_range(200);
    longint resumed;
    longint in_flight;
    string what = $sformatf("flr_refill round %0d", round);

    // The ring runs on live sources. Posted credits then stay out until the
    // FLR is under way, so the entries it stages queue inside the block, and
    // the pools drain with the sources quiet. Register reads would wait
    // behind the queued writes, so the pools are drained by window reads.
    set_sources(SRC_ALL, 100);
    start_ring(a, 6, 4);
    wait_entries(a, 6, 60000, what);
    hold_posted(vif.cycle + 40000);
    repeat (1500) @(posedge clk);
    set_sources(SRC_ALL, 0);
    repeat (3000) @(posedge clk);
    drain_by_reads(a);
    drain_by_reads(b);

    // Refill resumes and both VFs wait on it
    set_sources(SRC_ALL, 100);
    resumed = vif.cycle;
    repeat (800) @(posedge clk);
    held_reads(a, 2, reads);
    held_reads(b, 2, others);
    repeat (offset) @(posedge clk);
    flr_reads = reads;
    foreach (reads[i]) open.push_back(!reads[i].done);
    foreach (others[i]) waiting.push_back(!others[i].done);
    ring[a].running = 0;
    fork
      flr(a, latency);
      begin
        repeat (10) @(posedge clk);
        send_during_reset(a);
      end
      begin
        repeat (50) @(posedge clk);
        release_posted();
      end
    join
    in_flight = entries_since(a, flr_start_at[a]);
    first_level_after(a, what);
    check_flr_reads(open, what, reset_count);

    // The other VF gets the refill. A read of it still waiting at flr_req
    // with 600 cycles or more to its deadline must be served with words.
    foreach (others[i]) begin
      bit [31:0] h;
      bit racing = waiting[i] && others[i].arrival + CM_HRT_DEADLINE >= flr_start_at[a] + 600;
      wait_done(others[i], 4000);
      h = others[i].header_dw;
      racing_reads += racing;
      check(!h[CM_EH_RESET], $sformatf("%s: VF %0d read %0d header %h", what, b, i, h));
      check(
          !racing || h[7:0] > 0 && !h[CM_EH_EXPIRED], $sformatf(
          "%s: VF %0d read %0d waiting at flr_req, header %h, expected refill words", what, b, i, h
          ));
    end
    $display(
        "%s: FLR %0d cycles after refill resumed, flr_done after %0d, %0d of VF %0d reads open (%0d reset), %0d of VF %0d waiting, %0d entries in flight",
        what, flr_start_at[a] - resumed, latency, count_set(open), a, reset_count, count_set(
        waiting), b, in_flight);
    repeat (host.grace + 500) @(posedge clk);
    no_posted_since(a, a, flr_done_at[a], what);
    if (round == 0) expect_reset_state(a, what);
  end
  check(racing_reads > 0, "flr_refill: no round had a read of the other VF waiting at flr_req");
  start_ring(a, 6, 4);
  wait_entries(a, 6, 60000, "flr_refill after the last FLR");
  quiesce(40000);
endtask

// REC_FLR_SHARE
// The run without the FLR writes every delivery; the FLR run reads them back
// and compares each VF over the same windows
localparam int SHARE_SETTLE = 60000;
localparam int SHARE_TARGET = 6;

// Four sources valid every cycle make one digest per 256 cycles. The long
// window gives a VF of the lowest weight 30 blocks at that rate, so that a
// 10% loss is three blocks and not a matter of where the window closes.
localparam int SHARE_BLOCK_CYCLES = 256;
localparam int SHARE_BLOCKS = 30;

task automatic write_deliveries(string path);
  int fd = $fopen(path, "w");
  foreach (ref_model.window_log[i]) begin
    cm_expect e = ref_model.window_log[i];
    if (e.seen && e.bytes > 0) $fdisplay(fd, "D %0d %0d %0d", e.first_cycle, e.req.func, e.bytes);
  end
  foreach (host.log[i])
    if (host.log[i].kind == HOST_ENTRY)
      $fdisplay(fd, "D %0d %0d 64", host.log[i].cycle, host.log[i].func);
  $fclose(fd);
endtask

task automatic read_deliveries(string path, longint start, longint stop, output bit found,
                               ref longint bytes[CM_NFUNC]);
  int fd = $fopen(path, "r");
  string tag;
  longint cycle;
  int func;
  int amount;
  foreach (bytes[g]) bytes[g] = 0;
  found = fd != 0;
  check(found, $sformatf("flr_share: no deliveries of the run without the FLR in %s", path));
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s %d %d %d", tag, cycle, func, amount
  ) == 4)
    if (cycle >= start && cycle < stop && func >= 0 && func < CM_NFUNC) bytes[func] += amount;
  $fclose(fd);
endtask

task automatic share_traffic(int weight[CM_NFUNC]);
  for (int g = 1; g <= CM_NVF; g++) set_weight(g, weight[g]);
  for (int g = 1; g <= CM_NVF; g++) begin
    if (g % 2 == 0) start_ring(g, 8, 0);
    else start_reading(g);
  end
endtask

// Four VFs of each weight, shuffled over readers and rings
task automatic share_weights(ref int weight[CM_NFUNC], output int total);
  int order[$];
  for (int g = 1; g <= CM_NVF; g++) order.push_back(1 + (g - 1) % 8);
  order.shuffle();
  total = 0;
  weight[0] = 0;
  for (int g = 1; g <= CM_NVF; g++) begin
    weight[g] = order[g-1];
    total += weight[g];
  end
endtask

function automatic string share_percent(longint loss, longint bytes);
  if (bytes == 0) return "     -";
  return $sformatf("%5.1f%%", 100.0 * loss / bytes);
endfunction

// Loss of each VF over one window; the reset VF is listed but not judged
task automatic share_window(string what, string base_path, longint start, longint stop,
                            int weight[CM_NFUNC], int skip, output int misses);
  longint base[CM_NFUNC];
  longint got[CM_NFUNC];
  bit found;
  misses = 0;
  read_deliveries(base_path, start, stop, found, base);
  $display("%s: window of %0d cycles from flr_req", what, stop - start);
  $display("%s:  VF weight  kind   without    with    loss   loss", what);
  for (int g = 1; g <= CM_NVF; g++) begin
    longint loss;
    bit miss;
    got[g] = delivered(g, start, stop);
    loss   = base[g] - got[g];
    miss   = g != skip && loss > 0 && 10 * loss >= base[g];
    misses += miss;
    $display("%s: %3d %6d  %s %8d %7d %7d %s%s", what, g, weight[g], g % 2 ? "read " : "ring ",
             base[g], got[g], loss, share_percent(loss, base[g]),
             g == skip ? "  reset" : miss ? "  MISS" : "");
  end
endtask

task automatic test_flr_share(bit pf);
  int weight[CM_NFUNC];
  int total_weight;
  longint base[CM_NFUNC];
  longint got[CM_NFUNC];
  longint flr_at;
  longint long_cycles;
  longint latency = 0;
  longint back_at[CM_NFUNC];
  bit with_flr = !$test$plusargs("NO_FLR");
  string what = pf ? "flr_share_pf" : "flr_share";
  string base_path;
  bit found;
  int short_misses;
  int misses;
  boot(16'h0400);
  random_backpressure();
  wait_healthy(SRC_ALL, 20000);
  share_weights(weight, total_weight);
  long_cycles = longint'(SHARE_BLOCKS) * SHARE_BLOCK_CYCLES * total_weight;
  share_traffic(weight);
  repeat (SHARE_SETTLE) @(posedge clk);
  flr_at = vif.cycle;

  if (with_flr && !pf) begin
    int f = SHARE_TARGET;
    ring[f].running = 0;
    flr(f, latency);
    start_ring(f, 8, 0);
  end else if (with_flr) begin
    stop_all();
    flr(0, latency);

    // VFs come back with their weights, rings and readers
    share_traffic(weight);
  end
  while (vif.cycle < flr_at + long_cycles + 1000) @(posedge clk);

  if (!with_flr) begin
    write_deliveries("deliveries.txt");
    $display("%s: deliveries of the run without the FLR written up to cycle %0d", what, vif.cycle);
    stop_all();
    quiesce(40000);
    return;
  end

  // Both runs must agree up to the FLR, or the comparison means nothing
  if (!$value$plusargs("BASE=%s", base_path)) base_path = "deliveries.txt";
  read_deliveries(base_path, 0, flr_at, found, base);
  for (int g = 1; g <= CM_NVF; g++) begin
    got[g] = delivered(g, 0, flr_at);
    check(!found || got[g] == base[g], $sformatf(
          "%s: VF %0d has %0d bytes before the FLR, %0d in the run without it",
          what,
          g,
          got[g],
          base[g]
          ));
  end

  $display("%s: %s FLR at cycle %0d, flr_done after %0d cycles (limit 4000), weights total %0d",
           what, pf ? "PF" : $sformatf("VF %0d", SHARE_TARGET), flr_at, latency, total_weight);
  check(latency <= 4000, $sformatf("%s: FLR took %0d cycles", what, latency));

  // A PF FLR resets every VF, so only the long window is judged
  share_window(what, base_path, flr_at, flr_at + latency, weight, pf ? -1 : SHARE_TARGET,
               short_misses);
  share_window(what, base_path, flr_at, flr_at + long_cycles, weight, pf ? -1 : SHARE_TARGET,
               misses);
  $display(
      "%s: %0d VFs at or over 10%% loss from flr_req to flr_done (not judged), %0d over %0d cycles",
      what, short_misses, misses, long_cycles);
  check(misses == 0, $sformatf(
        "%s: %0d VFs lost 10%% or more of their share over %0d cycles", what, misses, long_cycles));

  if (pf) begin
    longint worst = 0;
    for (int g = 1; g <= CM_NVF; g++) begin
      back_at[g] = -1;
      foreach (ref_model.window_log[i]) begin
        cm_expect e = ref_model.window_log[i];
        if (e.seen && e.bytes > 0 && e.req.func == g && e.first_cycle >= flr_at + latency &&
            (back_at[g] < 0 || e.first_cycle < back_at[g]))
          back_at[g] = e.first_cycle;
      end
      foreach (host.log[i])
      if (host.log[i].func == g && host.log[i].kind == HOST_ENTRY && host.log[i].cycle >=
          flr_at + latency && (back_at[g] < 0 || host.log[i].cycle < back_at[g]))
        back_at[g] = host.log[i].cycle;
      if (back_at[g] >= 0 && back_at[g] - flr_at - latency > worst)
        worst = back_at[g] - flr_at - latency;
      check(back_at[g] >= 0, $sformatf("%s: VF %0d never served after re-enable", what, g));
    end
    $display("%s: every VF served again within %0d cycles of flr_done", what, worst);
  end
  stop_all();
  quiesce(40000);
endtask

// REC_RESET_TRAFFIC
task automatic test_reset_traffic();
  cm_req after[$];
  cm_req r;
  longint release_cycle;
  longint start;
  int lost_before;
  boot(16'h0500);
  random_backpressure();
  ctrl.np_allowance_pct = 100;
  for (int g = 1; g <= CM_NVF; g++) vif.msix_en[g] = 1'b1;
  wait_healthy(SRC_ALL, 20000);
  write_reg(0, CM_POOL_CFG + 4 * 3, 32'h0A03);
  write_reg(0, CM_HRT_CFG + 4 * 3, 32'h4);

  // EVERY CLASS OF TRAFFIC
  for (int g = 2; g <= 12; g += 2) start_ring(g, 6, 2);
  for (int g = 1; g <= 7; g += 2) start_reading(g);
  traffic_on = 1;
  fork
    register_loop(2, 100);
    register_loop(0, 100);
    read_loop(9, 1, 16, 50);
  join_none
  for (int g = 2; g <= 12; g += 2) wait_entries(g, 6, 100000, "reset_traffic");
  while (host.messages_seen == 0 && vif.cycle < 300000) @(posedge clk);
  repeat ($urandom_range(400)) @(posedge clk);
  while (ctrl.outstanding.size() == 0 || !vif.tx_valid) @(posedge clk);
  $display("reset_traffic: rst_n asserted at cycle %0d with %0d reads outstanding, tx_valid high",
           vif.cycle, ctrl.outstanding.size());
  lost_before = ctrl.lost_at_reset;
  stop_all();
  traffic_on = 0;
  vif.rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  check(ctrl.lost_at_reset > lost_before, "reset_traffic: no read was outstanding at reset");

  // Presented during reset and held, so that they go in the first cycle RX opens
  ctrl.drive_in_reset = 1;
  after.push_back(guest[0].make(REQ_MRD, CM_POOL_CFG + 4 * 3, 1, "read after reset"));
  after.push_back(guest[3].make(REQ_MRD, CM_RING_CTRL, 2, "read after reset"));
  after.push_back(guest[3].make(REQ_MRD, CM_REGION_MSIX + CM_MSIX_CTRL, 1, "read after reset"));
  after.push_back(guest[0].make(REQ_MRD, CM_HRT_CFG + 4 * 3, 1, "read after reset"));
  foreach (after[i]) guest[after[i].func].send_now(after[i]);
  repeat (2) @(posedge clk);
  vif.rst_n <= 1'b1;
  @(posedge clk);
  release_cycle = vif.cycle;
  foreach (after[i]) wait_done(after[i], 3000);
  ctrl.drive_in_reset = 0;
  check(after[0].arrival == rx_open_at, $sformatf(
        "reset_traffic: first access taken at cycle %0d, RX opened at %0d",
        after[0].arrival,
        rx_open_at
        ));
  check(after[0].first_dw == 32'h4008 && after[3].first_dw == 32'h2, $sformatf(
        "reset_traffic: POOL_CFG(3) %h HRT_CFG(3) %h after reset",
        after[0].first_dw,
        after[3].first_dw
        ));
  $display("reset_traffic: RX open %0d cycles after release, %0d reads dropped by the model",
           rx_open_at - release_cycle, ctrl.lost_at_reset - lost_before);
  expect_reset_state(4, "reset_traffic");

  // Everything works again
  wait_healthy(SRC_ALL, 20000);
  $display("reset_traffic: sources healthy again at cycle %0d", vif.cycle);
  for (int g = 2; g <= 12; g += 2) start_ring(g, 7, 3);
  for (int g = 1; g <= 7; g += 2) start_reading(g);
  traffic_on = 1;
  fork
    register_loop(4, 100);
  join_none
  for (int g = 2; g <= 12; g += 2) wait_entries(g, 6, 100000, "reset_traffic after reset");
  start = vif.cycle;
  while (host.msix[2].total() == 0 && vif.cycle < start + 60000) @(posedge clk);
  check(host.msix[2].total() > 0, "reset_traffic: no MSI-X message of VF 2 after reset");
  guest[11].window_read(CM_RD_MAX_DW, r);
  wait_done(r, 4000);
  stop_all();
  quiesce(40000);
endtask

// REC_RECOVER_RINGS AND REC_ZEROIZE_RINGS
// A read sent in the cycle after the write that it follows on RX
task automatic write_then_read(int f, bit [15:0] off, bit [31:0] data, int reader,
                               bit [15:0] read_off, int len, output cm_req write,
                               output cm_req read);
  write = guest[f].make(REQ_MWR, off, 1, "command");
  write.data[0] = data;
  read = guest[reader].make(REQ_MRD, read_off, len, "access after the command");
  while (ctrl.p_queue.size() > 0) @(posedge clk);
  guest[f].send_now(write);
  while (ctrl.p_queue.size() > 0) @(negedge clk);

  // Ahead of the reads other guests have queued, so it is the next TLP on RX
  guest[reader].send_now(read);
  void'(ctrl.np_queue.pop_back());
  ctrl.np_queue.push_front(read);
  wait_done(read, 4000);
endtask

task automatic rings_moving(int first, int last, longint earlier[CM_NFUNC], string what);
  for (int g = first; g <= last; g++) wait_entries(g, earlier[g] + 2, 60000, what);
endtask

task automatic test_recover_rings();
  longint earlier[CM_NFUNC];
  bit [31:0] value;
  cm_req write;
  cm_req read;
  boot(16'h0600);
  random_backpressure();
  wait_healthy(SRC_ALL, 20000);
  for (int g = 1; g <= 8; g++) start_ring(g, 6 + g % 4, g % 3);
  for (int g = 9; g <= 12; g++) start_reading(g);
  traffic_on = 1;
  fork
    register_loop(1, 300);
  join_none
  for (int g = 1; g <= 8; g++) wait_entries(g, 4, 100000, "recover_rings");

  for (int s = 0; s < CM_NSRC; s++) begin
    string what = $sformatf("recover_rings, source %0d", s);
    for (int g = 1; g <= 8; g++) earlier[g] = host.ring[g].entries;
    write_then_read(0, CM_SRC_CTRL, 32'h1 << s, 0, CM_SRC_STATE, 1, write, read);
    value = read.first_dw;
    check(read.arrival > write.arrival && read.arrival <= write.arrival + 10, $sformatf(
          "%s: read taken %0d cycles after the write", what, read.arrival - write.arrival));
    for (int k = 0; k < CM_NSRC; k++)
    check(src_state(value, k) == (k == s ? CM_SRC_STARTUP : CM_SRC_HEALTHY), $sformatf(
          "%s: SRC_STATE %h in the access after the recover", what, value));

    // A window read right behind the command on a ring VF
    write_then_read(0, CM_SRC_CTRL, 32'h0, 3, CM_REGION_WINDOW, CM_RD_MAX_DW, write, read);
    check(!read.header_dw[CM_EH_RESET], $sformatf(
          "%s: window read after the recover has header %h", what, read.header_dw));
    rings_moving(1, 8, earlier, what);
    wait_healthy(4'b0001 << s, 20000);
    $display("%s: every ring wrote on, source healthy again at cycle %0d", what, vif.cycle);
  end
  stop_all();
  quiesce(40000);
endtask

// Polls POOL_ZERO with a register read of a ring VF right behind each poll,
// so the read behind the first clear poll is the first access after the
// sweep. A window read of that VF follows it.
task automatic zeroize_rings(bit [31:0] command, int f, string what);
  cm_req poll;
  cm_req next;
  cm_req window;
  longint start;
  longint duration;
  bit busy = 1;
  bit saw_busy = 0;
  if (command[CM_POOL_ZERO_ALL]) cut_pools(0, CM_NVF);
  else cut_pools(command[5:0], command[5:0]);
  write_reg(0, CM_POOL_ZERO, command | (32'h1 << CM_POOL_ZERO_GO));
  start = vif.cycle;
  while (busy && vif.cycle < start + 20000) begin
    guest[0].reg_read(CM_POOL_ZERO, 1, poll);
    guest[f].reg_read(CM_FN_LEVEL, 1, next);
    wait_done(poll, 4000);
    busy = poll.first_dw[CM_POOL_ZERO_BUSY];
    saw_busy |= busy;
  end
  duration = vif.cycle - start;
  guest[f].window_read(CM_RD_MAX_DW, window);
  check(saw_busy, $sformatf("%s: POOL_ZERO never showed busy", what));
  check(!busy, $sformatf("%s: zeroize still busy after %0d cycles", what, duration));
  wait_done(next, 4000);
  wait_done(window, 4000);
  check(!window.header_dw[CM_EH_RESET] && !window.header_dw[CM_EH_BUSY], $sformatf(
        "%s: window read after the sweep has header %h", what, window.header_dw));
  $display("%s: busy clear after %0d cycles, FN_LEVEL %0d right after, next read header %h", what,
           duration, next.first_dw, window.header_dw);
endtask

task automatic test_zeroize_rings();
  longint earlier[CM_NFUNC];
  boot(16'h0700);
  random_backpressure();
  wait_healthy(SRC_ALL, 20000);
  for (int g = 1; g <= 8; g++) start_ring(g, 6 + g % 4, g % 3);
  for (int g = 9; g <= 12; g++) start_reading(g);
  traffic_on = 1;
  fork
    register_loop(2, 300);
  join_none
  for (int g = 1; g <= 8; g++) wait_entries(g, 4, 100000, "zeroize_rings");

  for (int round = 0; round < 4; round++) begin
    bit all = round % 2;
    int f = 1 + $urandom_range(7);
    string what = $sformatf(
        "zeroize_rings round %0d (%s)", round, all ? "all pools" : $sformatf("VF %0d", f)
    );
    for (int g = 1; g <= 8; g++) earlier[g] = host.ring[g].entries;
    zeroize_rings(all ? (32'h1 << CM_POOL_ZERO_ALL) : 32'(f), f, what);
    rings_moving(1, 8, earlier, what);
    repeat ($urandom_range(3000)) @(posedge clk);
  end
  stop_all();
  quiesce(40000);
endtask

// REC_FLR_WB
// Enough posted credit left for a 1-DW message
function automatic bit posted_can_start();
  return ctrl.fits(CRED_PH, 1) && ctrl.fits(CRED_PD, 1);
endfunction

task automatic wait_posted_spent(int timeout, string what);
  longint start = vif.cycle;
  while (posted_can_start() && vif.cycle < start + timeout) @(posedge clk);
  check(!posted_can_start(), $sformatf(
        "%s: posted credits not used up %0d cycles after they were held", what, timeout));
endtask

// Walks the VF's posted writes since its ring was enabled. A write-back may
// lag entries that were taken after it was built, but never reports an entry
// that has not arrived, and never goes backwards.
task automatic check_write_backs(int f, int k, longint enabled_at, string what, output int wbs);
  longint entries = 0;
  longint reported = 0;
  int slots = 1 << k;
  wbs = 0;
  foreach (host.log[i]) begin
    cm_host_write w = host.log[i];
    if (w.func != f || w.cycle < enabled_at) continue;
    if (w.kind == HOST_ENTRY) entries++;
    if (w.kind != HOST_WRITE_BACK) continue;
    wbs++;
    if (w.payload.size() != 2) begin
      check(0, $sformatf("%s: write-back at cycle %0d has %0d DW", what, w.cycle, w.payload.size()
            ));
      continue;
    end
    begin
      longint step = ((longint'(w.payload[0]) - reported) % slots + slots) % slots;
      check(w.payload[0] < slots && reported + step <= entries && step <= CM_WB_ENTRIES, $sformatf(
            "%s: write-back at cycle %0d reports producer %0d after %0d entries (%0d reported before)",
            what,
            w.cycle,
            w.payload[0],
            entries,
            reported
            ));
      check(w.payload[1] == 32'h1, $sformatf(
            "%s: write-back at cycle %0d carries status %h, the ring was running",
            what,
            w.cycle,
            w.payload[1]
            ));
      reported += step;
    end
  end
endtask

task automatic count_posted(int f, longint start, longint stop, output int entries, output int wbs);
  entries = 0;
  wbs = 0;
  foreach (host.log[i]) begin
    cm_host_write w = host.log[i];
    if (w.func != f || w.cycle < start || w.cycle >= stop) continue;
    if (w.kind == HOST_ENTRY) entries++;
    if (w.kind == HOST_WRITE_BACK) wbs++;
  end
endtask

// A write-back of the VF that the TX arbiter took and has not started
function automatic bit wb_on_arbiter(int f);
  for (int i = 0; i < 4; i++)
    if (u_cm_top.u_dma.u_out.arb_used_q[i] && u_cm_top.u_dma.u_out.arb_wb_q[i] &&
        u_cm_top.u_dma.u_out.arb_ring_q[i] == 5'(f - 1))
      return 1;
  return 0;
endfunction

task automatic test_flr_wb();
  int f = 4;
  int k = 8;
  int others[] = '{2, 3, 6, 7};
  int holds[] = '{1000, 2900, 1600, 2400, 2000, 1300};
  int queued_wbs = 0;
  longint counted_from = 0;
  boot(16'h0800);
  random_backpressure();
  for (int g = 1; g <= 8; g++) vif.msix_en[g] = 1'b1;
  wait_healthy(SRC_ALL, 20000);

  // The reset VF gets most of the entropy, so its ring has entries ready
  // when the posted queue starts to fill
  foreach (others[i]) set_weight(others[i], 1);
  foreach (others[i]) start_ring(others[i], 7, 2);

  foreach (holds[round]) begin
    longint earlier[CM_NFUNC];
    longint enabled_at;
    longint held_at;
    longint released_at;
    longint latency;
    int early_entries;
    int early_wbs;
    int late_entries;
    int late_wbs;
    int wbs;
    int taken_entries;
    int taken_wbs;
    int seen_entries;
    int seen_wbs;
    int before_entries;
    int before_wbs;
    longint counts_back_at = -1;
    cm_req counts[2];
    bit wb_point = round % 2;
    bit wb_waiting;
    string what = $sformatf(
        "flr_wb round %0d (%s offered, hold %0d)",
        round,
        wb_point ? "write-back" : "entries",
        holds[round]
    );

    // RING RUNS, THEN POSTED CREDITS STOP
    set_sources(SRC_ALL, 100);
    enabled_at = vif.cycle;
    start_ring(f, k, 3);
    wait_entries(f, 10 + round, 60000, what);
    hold_posted(vif.cycle + 80000);
    wait_posted_spent(40000, what);
    held_at = vif.cycle;

    // Draining the pool by window reads leaves the ring with no ready entry,
    // so its write-back is enqueued once its entry on the TX arbiter has
    // started. Posted headers are granted one at a time until that entry
    // has gone, and the write-back then waits.
    if (wb_point) begin
      int sent = host.ring[f].entries;
      set_sources(SRC_ALL, 0);
      repeat (200) @(posedge clk);
      drain_by_reads(f);
      repeat (100) @(posedge clk);
      for (int n = 0; n < 12 && host.ring[f].entries == sent; n++) begin
        return_one_held();
        repeat (200) @(posedge clk);
      end
      repeat (100) @(posedge clk);
    end else repeat (400 + 100 * round) @(posedge clk);
    for (int g = 1; g <= 8; g++) earlier[g] = host.ring[g].entries;

    // The counters say what the TX arbiter had taken of the ring before the
    // FLR. Their completions wait behind the held posted TLPs.
    guest[f].reg_read(CM_RING_ENTRIES, 1, counts[0]);
    guest[f].reg_read(CM_RING_WBS, 1, counts[1]);
    fork
      take_over(counts[0]);
      take_over(counts[1]);
    join
    fork
      begin
        while (!counts[1].done) @(posedge clk);
        counts_back_at = vif.cycle;
      end
    join_none
    repeat (20) @(posedge clk);

    // FLR WITH THE CREDITS HELD
    ring[f].running = 0;
    wb_waiting = wb_on_arbiter(f);
    fork
      flr(f, latency);
      begin
        repeat (holds[round]) @(posedge clk);
        released_at = vif.cycle;
        release_posted();
      end
    join
    count_posted(f, flr_start_at[f], flr_done_at[f], early_entries, early_wbs);
    count_posted(f, counted_from, flr_done_at[f], taken_entries, taken_wbs);
    foreach (counts[i]) wait_done(counts[i], 8000);
    count_posted(f, counted_from, counts[0].arrival, seen_entries, seen_wbs);
    check(counts[0].done && counts[0].first_dw >= seen_entries, $sformatf(
          "%s: RING_ENTRIES read %0d with %0d entries already arrived",
          what,
          counts[0].first_dw,
          seen_entries
          ));
    check(counts[0].first_dw <= taken_entries, $sformatf(
          "%s: RING_ENTRIES read %0d before flr_req, %0d entries arrived before flr_done",
          what,
          counts[0].first_dw,
          taken_entries
          ));
    check(counts[1].first_dw <= taken_wbs, $sformatf(
          "%s: RING_WBS read %0d before flr_req, %0d write-backs arrived before flr_done",
          what,
          counts[1].first_dw,
          taken_wbs
          ));
    count_posted(f, counted_from, flr_start_at[f], before_entries, before_wbs);
    queued_wbs += wb_waiting;
    counted_from = flr_done_at[f];
    set_sources(SRC_ALL, 100);
    repeat (host.grace) @(posedge clk);
    count_posted(f, flr_done_at[f], vif.cycle, late_entries, late_wbs);
    no_posted_since(f, f, flr_done_at[f], what);
    check_write_backs(f, k, enabled_at, what, wbs);
    first_level_after(f, what);
    foreach (others[i]) wait_entries(others[i], earlier[others[i]] + 2, 60000, what);
    $display(
        "%s: credits held %0d cycles before flr_req, flr_done after %0d, credits back after %0d, %0d entries and %0d write-backs of VF %0d before flr_done, %0d after, %0d write-backs in the round",
        what, flr_start_at[f] - held_at, latency, released_at - flr_start_at[f], early_entries,
        early_wbs, f, late_entries + late_wbs, wbs);
    $display(
        "%s: RING_ENTRIES %0d and RING_WBS %0d before flr_req, %0d and %0d arrived before it, %0d and %0d before flr_done, counter reads back %0d cycles after flr_done",
        what, counts[0].first_dw, counts[1].first_dw, before_entries, before_wbs, taken_entries,
        taken_wbs, counts_back_at - flr_done_at[f]);
  end
  check(queued_wbs > 0, "flr_wb: no round started the FLR with a write-back on the TX arbiter");
  start_ring(f, k, 3);
  wait_entries(f, 8, 60000, "flr_wb after the last FLR");
  stop_all();
  quiesce(40000);
endtask

// REC_FLR_INFLIGHT AND REC_FLR_INFLIGHT_ATS
// Each round makes one entry of the reset VF ready at a known cycle, by a
// doorbell on a full ring or by bus mastering returning over a full pool, and
// starts the FLR a different number of cycles later, so that the FLRs land
// across the entry's life in the engine. Some rounds first spend the posted
// credits, so that entries wait for the TX arbiter.
localparam int INFLIGHT_K = 6;

// A full ring takes nothing from the pool, and its function is not active.
// A 2-DW window read makes it active for 512 cycles and takes one word.
task automatic top_up(int f, int words, string what);
  bit [31:0] level;
  cm_req r;
  longint start = vif.cycle;
  read_reg(f, CM_FN_LEVEL, level);
  while (level < words && vif.cycle < start + 80000) begin
    guest[f].window_read(2, r);
    wait_done(r, 4000);
    repeat (300) @(posedge clk);
    read_reg(f, CM_FN_LEVEL, level);
  end
  check(level >= words, $sformatf(
        "%s: FN_LEVEL of VF %0d reads %0d, %0d wanted", what, f, level, words));
endtask

task automatic full_ring(int f, string what);
  ring[f].setup(INFLIGHT_K, 3);
  ring[f].program_msix();
  ring[f].enable();
  wait_entries(f, (1 << INFLIGHT_K) - 1, 200000, what);
  repeat (500) @(posedge clk);
  top_up(f, CM_DMA_GRANT_WORDS, what);
endtask

// Bus mastering off stops the ring but leaves it enabled, so the pool fills
task automatic parked_ring(int f, int words, string what);
  bit [31:0] level;
  longint start;
  vif.bus_master_en[f] = 1'b0;
  ring[f].setup(INFLIGHT_K, 3);
  ring[f].program_msix();
  ring[f].enable();
  start = vif.cycle;
  do begin
    repeat (200) @(posedge clk);
    read_reg(f, CM_FN_LEVEL, level);
  end while (level < words && vif.cycle < start + 60000);
  check(level >= words, $sformatf(
        "%s: FN_LEVEL of VF %0d reads %0d with bus mastering off", what, f, level));
endtask

task automatic doorbell_now(int f, longint count, output longint arrival);
  cm_req r = guest[f].make(REQ_MWR, CM_RING_CONS, 1, "doorbell");
  r.data[0] = 32'(count % (64'd1 << ring[f].k));
  ring[f].returned = count;
  ring[f].doorbells++;
  guest[f].send(r);
  while (r.arrival == 0 && !r.dropped) @(posedge clk);
  arrival = r.arrival;
endtask

// Window bytes a reader received from a cycle on
function automatic longint read_bytes_since(int f, longint cycle);
  longint bytes = 0;
  foreach (ref_model.window_log[i]) begin
    cm_expect e = ref_model.window_log[i];
    if (e.seen && e.req.func == f && e.first_cycle >= cycle) bytes += e.bytes;
  end
  return bytes;
endfunction

task automatic wait_read_bytes(int f, longint cycle, int timeout, string what);
  longint start = vif.cycle;
  while (read_bytes_since(
      f, cycle
  ) == 0 && vif.cycle < start + timeout)
    repeat (100) @(posedge clk);
  check(read_bytes_since(f, cycle) > 0, $sformatf(
        "%s: reader VF %0d got no entropy after cycle %0d", what, f, cycle));
endtask

int inflight_f = 5;
int inflight_rings[] = '{2, 3};
int inflight_readers[] = '{4, 7};

task automatic inflight_round(bit ats, bit by_doorbell, int offset, int hold, string what);
  int f = inflight_f;
  int slots = 1 << INFLIGHT_K;
  longint earlier[CM_NFUNC];
  longint ready_at;
  longint latency;
  int early;

  // ENTRY MADE READY
  if (!by_doorbell) parked_ring(f, 4 * CM_DMA_GRANT_WORDS, what);
  else if (!host.ring[f].enable || host.ring[f].entries < slots - 1) full_ring(f, what);
  else top_up(f, CM_DMA_GRANT_WORDS, what);
  foreach (inflight_rings[i]) earlier[inflight_rings[i]] = host.ring[inflight_rings[i]].entries;
  if (hold > 0) begin
    hold_posted(vif.cycle + 200000);
    wait_posted_spent(60000, what);
  end
  if (by_doorbell) doorbell_now(f, ring[f].returned + 1, ready_at);
  else begin
    vif.bus_master_en[f] <= 1'b1;
    @(posedge clk);
    ready_at = vif.cycle;
  end

  // FLR
  while (vif.cycle < ready_at + offset) @(posedge clk);
  fork
    flr(f, latency);
    begin
      if (offset % 3 == 1) begin
        repeat (20) @(posedge clk);
        send_during_reset(f);
      end
    end
    begin
      if (hold > 0) begin
        repeat (hold) @(posedge clk);
        release_posted();
      end
    end
  join
  early = entries_since(f, flr_start_at[f]);

  // NOTHING OF THE RESET VF AFTER FLR_DONE
  repeat (host.grace) @(posedge clk);
  no_posted_since(f, f, flr_done_at[f], what);
  expect_reset_state(f, what);

  // Dropped write numbers retire, so an invalidate after the FLR completes
  if (ats) begin
    void'(agent.invalidate(f, ring[f].ring_base() >> 12, 0, 0, 0));
    void'(agent.invalidate(3, ring[3].ring_base() >> 12, 2, 0, 0));
    wait_invals(f, 20000, what);
    wait_invals(3, 20000, what);
  end

  // OTHER VFS GO ON
  foreach (inflight_rings[i])
    wait_entries(inflight_rings[i], earlier[inflight_rings[i]] + 1, 80000, what);
  foreach (inflight_readers[i]) wait_read_bytes(inflight_readers[i], flr_done_at[f], 40000, what);
  $display(
      "%s: flr_req %0d cycles after the entry was made ready, flr_done after %0d, %0d entries of the reset VF between flr_req and flr_done",
      what, flr_start_at[f] - ready_at, latency, early);
endtask

task automatic test_flr_inflight(bit ats);
  int f = inflight_f;
  int slots = 1 << INFLIGHT_K;
  int doorbell_rounds = ats ? 10 : 6;
  int round = 0;
  longint life;
  longint arrival;
  string name = ats ? "flr_inflight_ats" : "flr_inflight";

  // Four posted headers, so that a hold stops posted TLPs soon
  random_backpressure();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 64;
  $display("%s: posted credits 4 header 64 data instead", name);
  boot(ats ? 16'h0A00 : 16'h0900);
  for (int g = 1; g <= 8; g++) vif.msix_en[g] = 1'b1;
  if (ats) begin
    agent.latency_min = 300;
    agent.latency_max = 900;
    agent.u_pct = 0;
    agent.inval_mask = '0;
    agent.inval_mask[3] = 1'b1;
    vif.ats_en[f] = 1'b1;
    vif.ats_en[3] = 1'b1;

    // A translated write taken before the FLR leaves only when the held
    // credits return, up to 1,500 cycles after flr_req
    agent.grace = 2000;
  end
  wait_healthy(SRC_ALL, 20000);

  // OTHER VFS
  // Weight 1 against 8 leaves most digests to the reset VF
  foreach (inflight_rings[i]) set_weight(inflight_rings[i], 1);
  foreach (inflight_readers[i]) set_weight(inflight_readers[i], 1);
  foreach (inflight_rings[i]) start_ring(inflight_rings[i], 7, 2);
  foreach (inflight_readers[i]) start_reading(inflight_readers[i]);
  traffic_on = 1;
  fork
    register_loop(2, 300);
  join_none
  if (ats) agent.inval_gap = 20000;

  // BUS MASTERING RETURNS
  // The pool holds four entries, which leave back to back. Translation
  // requests wait for bus mastering, so these rounds run without ATS.
  if (!ats) begin
    for (int i = 0; i < 10; i++)
    inflight_round(ats, 0, 20 * i, 0, $sformatf(
                   "%s round %0d (bus mastering, offset %0d)", name, round++, 20 * i));
    inflight_round(ats, 0, 40, 600, $sformatf(
                   "%s round %0d (bus mastering, offset 40, hold 600)", name, round++));
  end

  // ENTRY LIFE WITHOUT AN FLR
  // From the doorbell's arrival to the entry at the host
  full_ring(f, $sformatf("%s calibration", name));
  doorbell_now(f, 1, arrival);
  while (host.ring[f].entries < slots && vif.cycle < arrival + 20000) @(posedge clk);
  life = vif.cycle - arrival;
  check(host.ring[f].entries == slots, $sformatf(
        "%s: no entry %0d cycles after a doorbell on a full ring", name, life));
  $display("%s: entry at the host %0d cycles after its doorbell", name, life);

  // DOORBELLS
  // Offsets cover the calibrated life and a little more
  for (int i = 0; i < doorbell_rounds; i++) begin
    int offset = int'(i * (life + 8) / (doorbell_rounds - 1));
    inflight_round(ats, 1, offset, 0, $sformatf(
                   "%s round %0d (doorbell, offset %0d)", name, round++, offset));
  end

  // The same with the posted credits spent, so that the entry waits staged
  // or numbered for the TX arbiter until they return
  for (int i = 0; i < 5; i++) begin
    int offset = int'(i * (life + 20) / 4);
    inflight_round(
        ats, 1, offset, 300 * (i + 1), $sformatf(
        "%s round %0d (doorbell, offset %0d, hold %0d)", name, round++, offset, 300 * (i + 1)));
  end

  // The ring runs again once programmed
  start_ring(f, 7, 3);
  wait_entries(f, 8, 60000, $sformatf("%s after the last FLR", name));
  if (ats) agent.inval_gap = 0;
  quiesce(40000);
  if (ats) begin
    wait_invals(f, 20000, name);
    wait_invals(3, 20000, name);
  end
endtask

// REC_FLR_MISSION
// Held reads of a ring VF wait on refill beside another VF's, while entries of
// its ring wait inside the block for posted credits. Each round starts the
// FLR at a different offset from the refill's resumption.
task automatic test_flr_mission();
  int a = 9;
  int b = 10;
  int rings[] = '{2, 4};
  int rounds = 6;
  int racing_reads = 0;
  int queued_rounds = 0;
  longint latency;
  random_backpressure();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 64;
  $display("flr_mission: posted credits 4 header 64 data instead");
  boot(16'h0B00);
  vif.msix_en[a] = 1'b1;
  wait_healthy(SRC_ALL, 20000);
  foreach (rings[i]) set_weight(rings[i], 1);
  set_weight(3, 1);
  foreach (rings[i]) start_ring(rings[i], 7, 2);
  start_reading(3);

  for (int round = 0; round < rounds; round++) begin
    cm_req reads[$];
    cm_req others[$];
    bit open[$];
    bit waiting[$];
    int reset_count;
    int offset = 40 * round + $urandom_range(40);
    longint earlier[CM_NFUNC];
    longint resumed;
    longint held_at;
    int in_flight;
    string what = $sformatf("flr_mission round %0d", round);

    // RING ENTRIES WAIT FOR CREDITS
    // The posted credits stay out until the FLR is under way. The ring
    // stages entries on live sources, and then the pools drain with the
    // sources quiet. Register reads would wait behind the queued writes, so
    // the pools are drained by window reads.
    set_sources(SRC_ALL, 100);
    start_ring(a, 6, 4);
    wait_entries(a, 6, 60000, what);
    hold_posted(vif.cycle + 200000);
    wait_posted_spent(60000, what);
    held_at = vif.cycle;
    repeat (1500) @(posedge clk);
    ring[a].running = 0;
    set_sources(SRC_ALL, 0);
    repeat (3000) @(posedge clk);
    drain_by_reads(a);
    drain_by_reads(b);
    foreach (rings[i]) earlier[rings[i]] = host.ring[rings[i]].entries;

    // REFILL RESUMES AND BOTH VFS WAIT ON IT
    set_sources(SRC_ALL, 100);
    resumed = vif.cycle;
    repeat (800) @(posedge clk);
    held_reads(a, 2, reads);
    held_reads(b, 2, others);
    repeat (offset) @(posedge clk);
    flr_reads = reads;
    foreach (reads[i]) open.push_back(!reads[i].done);
    foreach (others[i]) waiting.push_back(!others[i].done);
    fork
      flr(a, latency);
      begin
        repeat (10) @(posedge clk);
        send_during_reset(a);
      end
      begin
        repeat (50 + 100 * round) @(posedge clk);
        release_posted();
      end
    join
    in_flight = entries_since(a, flr_start_at[a]);
    queued_rounds += in_flight > 0;
    first_level_after(a, what);
    check_flr_reads(open, what, reset_count);

    // The other VF gets the refill. A read of it still waiting at flr_req
    // with 600 cycles or more to its deadline must be served with words.
    foreach (others[i]) begin
      bit [31:0] h;
      bit racing = waiting[i] && others[i].arrival + CM_HRT_DEADLINE >= flr_start_at[a] + 600;
      wait_done(others[i], 4000);
      h = others[i].header_dw;
      racing_reads += racing;
      check(!h[CM_EH_RESET], $sformatf("%s: VF %0d read %0d header %h", what, b, i, h));
      check(
          !racing || h[7:0] > 0 && !h[CM_EH_EXPIRED], $sformatf(
          "%s: VF %0d read %0d waiting at flr_req, header %h, expected refill words", what, b, i, h
          ));
    end

    // NOTHING OF THE RESET VF AFTER FLR_DONE, AND THE OTHER RINGS GO ON
    repeat (host.grace + 500) @(posedge clk);
    no_posted_since(a, a, flr_done_at[a], what);
    if (round == 0) expect_reset_state(a, what);
    foreach (rings[i]) wait_entries(rings[i], earlier[rings[i]] + 1, 80000, what);
    $display(
        "%s: credits out %0d cycles before flr_req, FLR %0d cycles after refill resumed, flr_done after %0d, %0d of VF %0d reads open (%0d reset), %0d of VF %0d waiting, %0d entries of VF %0d between flr_req and flr_done",
        what, flr_start_at[a] - held_at, flr_start_at[a] - resumed, latency, count_set(open), a,
        reset_count, count_set(waiting), b, in_flight, a);
  end
  check(racing_reads > 0, "flr_mission: no round had a read of the other VF waiting at flr_req");
  start_ring(a, 6, 4);
  wait_entries(a, 6, 60000, "flr_mission after the last FLR");
  quiesce(40000);
endtask

// REC_WB_QUEUED
// A ring's write-back waits in the block for posted credits when the ring is
// shut down, loses bus mastering or is disabled. Threshold messages may only
// follow entries that write-backs reported, and the counters must agree with
// what reached the host.
task automatic queue_write_back(int f, string what);
  hold_posted(vif.cycle + 200000);
  wait_posted_spent(60000, what);

  // The ring goes on staging until the TX arbiter's posted queue is full
  repeat (8000) @(posedge clk);
  ring[f].running = 0;
  set_sources(SRC_ALL, 0);
  repeat (300) @(posedge clk);

  // Held reads leave the ring with no ready entry, so its write-back is due
  drain_by_reads(f);
  repeat (200) @(posedge clk);
endtask

task automatic ring_counts(int f, string what);
  bit [31:0] value;
  cm_ring_state st = host.ring[f];
  read_reg(f, CM_RING_ENTRIES, value);
  check(value == st.stat_entries, $sformatf(
        "%s: RING_ENTRIES %0d, host received %0d entries", what, value, st.stat_entries));
  read_reg(f, CM_RING_WBS, value);
  check(value == st.stat_wbs, $sformatf(
        "%s: RING_WBS %0d, host received %0d write-backs", what, value, st.stat_wbs));
  read_reg(f, CM_RING_MSGS, value);
  check(value == st.stat_requests, $sformatf(
        "%s: RING_MSGS %0d, the host model expects %0d requests", what, value, st.stat_requests));
  read_reg(f, CM_FN_MSGS, value);
  check(value == host.msix[f].total(), $sformatf(
        "%s: FN_MSGS %0d, host received %0d messages", what, value, host.msix[f].total()));
  for (int v = 0; v < 2; v++)
    check(host.msix[f].messages[v] == host.msix[f].events[v], $sformatf(
          "%s: vector %0d has %0d messages for %0d events",
          what,
          v,
          host.msix[f].messages[v],
          host.msix[f].events[v]
          ));
endtask

task automatic test_wb_queued();
  int f = 6;
  int k = 7;
  string actions[] = '{
      "disable",
      "shutdown",
      "disable",
      "shutdown",
      "bus mastering off",
      "bus mastering off",
      "none"
  };
  int thresholds[] = '{1000, 1000, 0, 0, 1000, 3, 1000};
  string burst_actions[] = '{
      "bus mastering off",
      "bus mastering off",
      "bus mastering off",
      "shutdown",
      "shutdown",
      "disable"
  };
  int burst_thresholds[] = '{1000, 0, 5, 1000, 0, 1000};
  int pair_thresholds[] = '{1000, 0};
  int flr_thresholds[] = '{1000, 3, 1000, 5};
  int new_thresholds[] = '{0, 0, 1000, 0};
  random_backpressure();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 64;
  $display("wb_queued: posted credits 4 header 64 data instead");
  boot(16'h0C00);
  vif.msix_en[f] = 1'b1;
  vif.msix_en[2] = 1'b1;
  wait_healthy(SRC_ALL, 20000);
  set_weight(2, 1);
  set_weight(3, 1);
  start_ring(2, 7, 2);
  start_reading(3);

  // PAIRS
  // Two parked rings resume together with the posted credits out. The VF
  // under test has two entries in its capped pool, and its bus mastering
  // falls while the second waits behind the other ring's entries. The
  // credits return before bus mastering does.
  foreach (pair_thresholds[round]) begin
    int g = 8;
    string what = $sformatf("wb_queued pair %0d (threshold %0d)", round, pair_thresholds[round]);
    bit [31:0] level;
    longint earlier;
    set_sources(SRC_ALL, 100);
    write_reg(0, CM_POOL_CFG + 16'(4 * f), (32'(CM_CAP_MIN_RING) << CM_POOL_CFG_CAP_LO) | 32'd8);
    vif.bus_master_en[f] = 1'b0;
    vif.bus_master_en[g] = 1'b0;
    vif.msix_en[g] = 1'b1;
    ring[g].setup(7, 0);
    ring[g].program_msix();
    ring[g].enable();
    ring[f].setup(k, pair_thresholds[round]);
    ring[f].program_msix();
    ring[f].enable();
    do begin
      repeat (200) @(posedge clk);
      read_reg(g, CM_FN_LEVEL, level);
    end while (level < 10 * CM_DMA_GRANT_WORDS);
    do begin
      repeat (200) @(posedge clk);
      read_reg(f, CM_FN_LEVEL, level);
    end while (level < 2 * CM_DMA_GRANT_WORDS);
    hold_posted(vif.cycle + 200000);
    wait_posted_spent(60000, what);
    earlier = host.ring[f].stat_wbs;
    vif.bus_master_en[f] = 1'b1;
    vif.bus_master_en[g] = 1'b1;
    repeat (300) @(posedge clk);
    vif.bus_master_en[f] = 1'b0;
    repeat (100) @(posedge clk);
    release_posted();
    repeat (600) @(posedge clk);
    vif.bus_master_en[f] = 1'b1;
    ring[f].running = 1;
    fork
      ring[f].run(vif.cycle + 20000);
    join_none
    wait_entries(f, host.ring[f].entries + 8, 80000, what);
    repeat (1000) @(posedge clk);
    ring[f].running = 0;
    repeat (3000) @(posedge clk);
    ring_counts(f, what);
    $display(
        "%s: %0d write-backs before the action, %0d after, %0d and %0d messages of vectors 0 and 1",
        what, earlier, host.ring[f].stat_wbs - earlier, host.msix[f].messages[0],
        host.msix[f].messages[1]);
    ring[f].disable_ring();
    ring[g].disable_ring();
    set_weight(f, 8);
    repeat (host.grace) @(posedge clk);
  end

  // BURSTS
  // A pool filled while bus mastering is off sends entries back to back when
  // it returns, so write-backs queue behind entries still in the engine when
  // the posted credits run out
  foreach (burst_actions[round]) begin
    string what = $sformatf(
        "wb_queued burst %0d (%s, threshold %0d)",
        round,
        burst_actions[round],
        burst_thresholds[round]
    );
    bit [31:0] level;
    longint earlier;
    set_sources(SRC_ALL, 100);
    vif.bus_master_en[f] = 1'b0;
    ring[f].setup(k, burst_thresholds[round]);
    ring[f].program_msix();
    ring[f].enable();
    do begin
      repeat (200) @(posedge clk);
      read_reg(f, CM_FN_LEVEL, level);
    end while (level < 12 * CM_DMA_GRANT_WORDS);
    hold_posted(vif.cycle + 200000);
    wait_posted_spent(60000, what);
    earlier = host.ring[f].stat_wbs;
    vif.bus_master_en[f] = 1'b1;
    repeat (300 + 100 * round) @(posedge clk);
    case (burst_actions[round])
      "shutdown": guest[f].reg_write(CM_RING_CONS, 32'((1 << k) + 3));
      "disable": ring[f].disable_ring();
      default: vif.bus_master_en[f] = 1'b0;
    endcase
    repeat (200) @(posedge clk);
    release_posted();
    if (burst_actions[round] == "bus mastering off") begin
      repeat (300) @(posedge clk);
      vif.bus_master_en[f] = 1'b1;
      ring[f].running = 1;
      fork
        ring[f].run(vif.cycle + 20000);
      join_none
      wait_entries(f, host.ring[f].entries + 8, 60000, what);
      repeat (1000) @(posedge clk);
      ring[f].running = 0;
    end
    if (burst_actions[round] == "shutdown")
      wait_messages(f, CM_VEC_RING_ERR, host.msix[f].events[CM_VEC_RING_ERR], 8000, what);
    repeat (3000) @(posedge clk);
    if (burst_actions[round] == "shutdown")
      check(host.ring[f].status_wb_seen, $sformatf("%s: no status write-back", what));
    ring_counts(f, what);
    $display(
        "%s: %0d write-backs before the action, %0d after, %0d and %0d messages of vectors 0 and 1",
        what, earlier, host.ring[f].stat_wbs - earlier, host.msix[f].messages[0],
        host.msix[f].messages[1]);
    if (host.ring[f].enable) ring[f].disable_ring();
    repeat (host.grace) @(posedge clk);
  end

  foreach (actions[round]) begin
    string what = $sformatf(
        "wb_queued round %0d (%s, threshold %0d)", round, actions[round], thresholds[round]
    );
    longint earlier;

    // RING RUNS, THEN ITS WRITE-BACK WAITS
    set_sources(SRC_ALL, 100);
    start_ring(f, k, thresholds[round]);
    wait_entries(f, 12, 60000, what);
    queue_write_back(f, what);
    earlier = host.ring[f].stat_wbs;

    // ACTION, WITH THE CREDITS OUT FOR A WHILE
    // Writes taken before the action may still leave, so the credits return
    // well inside the host model's grace
    case (actions[round])
      "shutdown": guest[f].reg_write(CM_RING_CONS, 32'((1 << k) + 3));
      "disable": ring[f].disable_ring();
      "bus mastering off": vif.bus_master_en[f] = 1'b0;
      default: ;
    endcase
    repeat (200) @(posedge clk);
    release_posted();
    set_sources(SRC_ALL, 100);
    if (actions[round] == "bus mastering off" || actions[round] == "none") begin
      repeat (300) @(posedge clk);
      vif.bus_master_en[f] = 1'b1;

      // The ring goes on and reports again
      ring[f].running = 1;
      fork
        ring[f].run(vif.cycle + 20000);
      join_none
      wait_entries(f, host.ring[f].entries + 8, 60000, what);
      repeat (1000) @(posedge clk);
      ring[f].running = 0;
    end
    if (actions[round] == "shutdown")
      wait_messages(f, CM_VEC_RING_ERR, host.msix[f].events[CM_VEC_RING_ERR], 8000, what);

    // QUIET, THEN THE COUNTS
    repeat (3000) @(posedge clk);
    if (actions[round] == "shutdown")
      check(host.ring[f].status_wb_seen, $sformatf("%s: no status write-back", what));
    ring_counts(f, what);
    $display(
        "%s: %0d write-backs before the action, %0d after, %0d and %0d messages of vectors 0 and 1",
        what, earlier, host.ring[f].stat_wbs - earlier, host.msix[f].messages[0],
        host.msix[f].messages[1]);
    if (host.ring[f].enable) ring[f].disable_ring();
    repeat (host.grace) @(posedge clk);
  end

  // FLR WITH THE WRITE-BACK WAITING
  // The ring is enabled again, with its write-backs moved, the moment
  // flr_done is seen, while the credits may still be out. Nothing of the old
  // ring may reach the host, and the new ring's thresholds start from zero.
  foreach (flr_thresholds[round]) begin
    string what = $sformatf(
        "wb_queued FLR %0d (threshold %0d, then %0d)",
        round,
        flr_thresholds[round],
        new_thresholds[round]
    );
    longint latency;
    bit finished = 0;
    set_sources(SRC_ALL, 100);
    start_ring(f, k, flr_thresholds[round]);
    wait_entries(f, 12, 60000, what);
    queue_write_back(f, what);
    fork
      begin
        flr(f, latency);
        finished = 1;
      end
      begin
        repeat (1500) @(posedge clk);
        release_posted();
      end
    join_none
    while (!finished) @(posedge clk);
    ring[f].setup(k, new_thresholds[round]);
    ring[f].wb = ring[f].wb_address(1 + round % 2);
    ring[f].write64(CM_RING_WB_LO, ring[f].wb);
    ring[f].program_msix();
    ring[f].enable();
    set_sources(SRC_ALL, 100);
    fork
      ring[f].run(vif.cycle + 20000);
    join_none
    while (posted_hold) @(posedge clk);
    wait_entries(f, 16, 60000, what);
    repeat (1000) @(posedge clk);
    ring[f].running = 0;
    repeat (3000) @(posedge clk);
    ring_counts(f, what);
    $display("%s: flr_done after %0d cycles, %0d write-backs and %0d vector 0 messages since",
             what, latency, host.ring[f].stat_wbs, host.msix[f].messages[0]);
    ring[f].disable_ring();
    repeat (host.grace) @(posedge clk);
  end
  stop_all();
  quiesce(40000);
endtask

// REC_MSIX_EARLY AND REC_MSIX_EARLY_LATE
// Right after reset, with no posted credit granted, several VFs enable rings
// of a bad size. Their status write-backs and vector 1 messages queue, and
// the VFs are reset together while they wait. Each ring is enabled again as
// soon as its FLR ends, and the credits are granted some cycles after
// flr_req. Nothing queued before the FLR may leave, whether in the ring
// engine or already taken by the TX arbiter, so every FLR finishes within
// 4,000 cycles however late the credits come.
task automatic grant_posted(int headers);
  cm_credit_return c = new();
  c.kind = CRED_PH;
  c.amount = headers;
  c.due = vif.cycle;
  ctrl.returns.push_back(c);
endtask

// One posted header, with the data credits of the same TLP, comes back
// while the others stay held
task automatic return_one_held();
  int kinds[2] = '{CRED_PH, CRED_PD};
  foreach (kinds[k]) begin
    int found = -1;
    foreach (ctrl.returns[i]) if (found < 0 && ctrl.returns[i].kind == kinds[k]) found = i;
    check(found >= 0 || k > 0, "no posted header credit held to return");
    if (found < 0) continue;
    ctrl.limit[kinds[k]] = (ctrl.limit[kinds[k]] + ctrl.returns[found].amount) %
        ctrl.modulus(kinds[k]);
    ctrl.returns.delete(found);
  end
endtask

// Several FLRs from one process, because requests driven by parallel
// processes in one cycle overwrite each other in Verilator. Each VF's ring is
// enabled again in the cycle its flr_done is seen to fall.
task automatic flr_several(int vfs[], int limit, ref longint latency[CM_NFUNC]);
  bit [CM_NFUNC-1:0] open = '0;
  bit [CM_NFUNC-1:0] falling;
  longint start;
  foreach (vfs[i]) begin
    cut_pools(vfs[i], vfs[i]);
    ref_model.flr_begin(vfs[i]);
    open[vfs[i]] = 1'b1;
  end
  vif.flr_req <= vif.flr_req | open;
  @(posedge clk);
  start = vif.cycle;
  foreach (vfs[i]) flr_start_at[vfs[i]] = start;
  while (open != 0 && vif.cycle < start + limit + 1000) begin
    falling = open & vif.flr_done;
    foreach (vfs[i]) begin
      int f = vfs[i];
      if (!falling[f]) continue;
      latency[f] = vif.cycle - start;
      flr_done_at[f] = vif.cycle;
      flr_expected[f] = 1;
      check(pool_nonzero(f) == 0, $sformatf("pool of VF %0d not empty at flr_done", f));
    end
    open &= ~falling;
    if (falling != 0) vif.flr_req <= vif.flr_req & ~falling;
    @(posedge clk);
    if (falling != 0)
      fork
        automatic bit [CM_NFUNC-1:0] ended = falling;
        begin
          @(posedge clk);
          foreach (vfs[i]) begin
            int f = vfs[i];
            if (!ended[f]) continue;
            check(!vif.flr_done[f], $sformatf(
                  "flr_done[%0d] still high a cycle after flr_req fell", f));
            flr_expected[f] = 0;
            ref_model.flr_end(f);
          end
          foreach (vfs[i]) if (ended[vfs[i]]) restart_ring(vfs[i]);
        end
      join_none
  end
  foreach (vfs[i]) begin
    check(!open[vfs[i]], $sformatf("FLR of VF %0d never finished", vfs[i]));
    check(open[vfs[i]] || latency[vfs[i]] <= limit, $sformatf(
          "flr_done[%0d] %0d cycles after flr_req", vfs[i], latency[vfs[i]]));
  end
endtask

// Enabled again at once, with write-backs moved, so a status write-back
// still queued from before the FLR would now be sent
int restarted;

task automatic restart_ring(int f);
  fork
    begin
      ring[f].setup(6, 1000);
      ring[f].wb = ring[f].wb_address(1);
      ring[f].write64(CM_RING_WB_LO, ring[f].wb);
      ring[f].program_msix();
      ring[f].enable();
      restarted++;
    end
  join_none
endtask

task automatic test_msix_early();
  int vfs[] = '{1, 2, 3, 4, 5, 6, 7, 8};
  longint latency[CM_NFUNC];
  longint flr_at;
  int grant_after = 1500;
  void'($value$plusargs("GRANT_AFTER=%d", grant_after));
  ctrl.credit_inf[CRED_PH]  = 0;
  ctrl.credit_inf[CRED_PD]  = 0;
  ctrl.credit_init[CRED_PH] = 0;
  ctrl.credit_init[CRED_PD] = 256;
  foreach (vfs[i]) vif.msix_en[vfs[i]] = 1'b1;
  boot(16'h0D00);

  // Bad sizes shut the rings down at once
  foreach (vfs[i]) begin
    ring[vfs[i]].program_msix();
    ring[vfs[i]].setup(6, 0);
    guest[vfs[i]].reg_write(CM_RING_SIZE, 32'd5);
    ring[vfs[i]].enable();
  end
  repeat (100) @(posedge clk);
  flr_at = vif.cycle + 1;
  $display("msix_early: FLRs at cycle %0d, %0d cycles after RX opened", flr_at,
           flr_at - rx_open_at);

  // FLRS WITH THE POSTED QUEUE FULL
  fork
    begin
      repeat (grant_after) @(posedge clk);
      grant_posted(64);
    end
  join_none
  flr_several(vfs, grant_after + 4000, latency);
  while (restarted < $size(vfs)) @(posedge clk);
  repeat (host.grace) @(posedge clk);
  foreach (vfs[i]) begin
    int f = vfs[i];
    foreach (host.log[n])
    if (host.log[n].func == f && host.log[n].cycle >= flr_done_at[f] &&
        host.log[n].kind != HOST_ENTRY && host.log[n].payload.size() == 2)
      check(host.log[n].payload[1] == 32'h1, $sformatf(
            "msix_early: VF %0d write-back at cycle %0d after flr_done carries status %h",
            f,
            host.log[n].cycle,
            host.log[n].payload[1]
            ));
    check(latency[f] <= 4000, $sformatf(
          "msix_early: VF %0d flr_done after %0d cycles", f, latency[f]));
    check(posted_since(f, flr_at) == posted_since(f, flr_done_at[f]), $sformatf(
          "msix_early: VF %0d sent %0d posted TLPs between flr_req and flr_done",
          f,
          posted_since(
              f, flr_at
          ) - posted_since(
              f, flr_done_at[f]
          )
          ));
    $display(
        "msix_early: VF %0d flr_done after %0d cycles, %0d posted TLPs of it between flr_req and flr_done, %0d after flr_done",
        f, latency[f], posted_since(f, flr_at) - posted_since(f, flr_done_at[f]), posted_since(
        f, flr_done_at[f]));
  end

  // The new rings write and report, with no threshold message
  foreach (vfs[i]) wait_entries(vfs[i], 4, 60000, "msix_early after the FLRs");
  quiesce(40000);
  foreach (vfs[i]) ring_counts(vfs[i], $sformatf("msix_early VF %0d", vfs[i]));
endtask

// REC_WB_STUCK
// No posted credit is granted after reset, so ring entries and write-backs of
// eight VFs wait in the block. Bus mastering of every VF falls, the credits
// come while it is off, and the rings then go on. The thresholds are never
// reached, so no vector 0 message may follow.
task automatic test_wb_stuck();
  int vfs[] = '{1, 2, 3, 4, 5, 6, 7, 8};
  ctrl.credit_inf[CRED_PH]  = 0;
  ctrl.credit_inf[CRED_PD]  = 0;
  ctrl.credit_init[CRED_PH] = 0;
  ctrl.credit_init[CRED_PD] = 256;
  foreach (vfs[i]) vif.msix_en[vfs[i]] = 1'b1;
  boot(16'h0E00);
  foreach (vfs[i]) begin
    ring[vfs[i]].program_msix();
    ring[vfs[i]].setup(6, 1000);
    ring[vfs[i]].enable();
  end
  wait_healthy(SRC_ALL, 20000);
  repeat (6000) @(posedge clk);

  // Credits for about two entries of each ring
  grant_posted(16);
  repeat (2000) @(posedge clk);

  // Empty pools leave no ring ready, so write-backs fall due behind the
  // entries already waiting
  set_sources(SRC_ALL, 0);
  repeat (3000) @(posedge clk);
  foreach (vfs[i]) drain_by_reads(vfs[i]);
  repeat (200) @(posedge clk);

  foreach (vfs[i]) vif.bus_master_en[vfs[i]] = 1'b0;
  repeat (100) @(posedge clk);
  grant_posted(64);
  repeat (600) @(posedge clk);
  foreach (vfs[i]) vif.bus_master_en[vfs[i]] = 1'b1;
  set_sources(SRC_ALL, 100);
  foreach (vfs[i]) wait_entries(vfs[i], host.ring[vfs[i]].entries + 4, 80000, "wb_stuck");
  quiesce(40000);
  foreach (vfs[i]) ring_counts(vfs[i], $sformatf("wb_stuck VF %0d", vfs[i]));
endtask

// REC_FLR_QUEUED_DROP AND REC_FLR_QUEUED_DROP_LATE
// The posted credits are spent and another VF's ring write stops part way
// onto the TX port, so the reset VF's only entry waits behind it in the ring
// engine. Nothing of the reset VF is in the TX arbiter at flr_req, so its
// FLR has nothing to wait for, however late the credits come. The engine
// takes no second entry behind a stalled write, so the reset VF's entry is
// always one deep, and the rounds vary the time from its grant to flr_req
// and from flr_req to the credits' return. A ring has at most one TLP on
// the TX arbiter that has not started, so a third VF's entry fills 5 of the
// posted port's 9 beats first.
localparam int QUEUED_K = 6;

int queued_f = 5;
int queued_head = 2;  // its write waits at the head
int queued_fill = 3;  // its entry waits whole on the TX arbiter
int queued_reader = 7;

// ENGINE QUEUE
// Functions of the entries granted to the ring engine whose last beat the
// TX arbiter has not taken, oldest first, seen on the engine's pool and TX
// ports inside the block. Write-backs are not listed.
int engine_funcs[$];
int grant_funcs[$];
int port_func;
bit port_entry;
int port_entries[CM_NFUNC];  // first beats taken on the engine's TX port
int port_wbs[CM_NFUNC];

always @(posedge clk) begin
  if (vif.rst_n !== 1'b1) begin
    engine_funcs.delete();
    grant_funcs.delete();
  end else begin
    if (u_cm_top.dma_pool_req_valid && u_cm_top.pool_dma_req_ready)
      grant_funcs.push_back(int'(u_cm_top.dma_pool_req_func));
    if (u_cm_top.pool_dma_gnt_valid && grant_funcs.size() > 0) begin
      automatic int g = grant_funcs.pop_front();
      if (u_cm_top.pool_dma_gnt_ok) engine_funcs.push_back(g);
    end
    if (u_cm_top.dma_txa_valid && u_cm_top.txa_dma_ready) begin
      if (u_cm_top.dma_txa_sop) begin
        port_func  = int'(u_cm_top.dma_txa_data[CM_PD_FUNC_LO+:6]);
        port_entry = u_cm_top.dma_txa_data[CM_PD_LEN_LO+:10] == 10'd16;
        if (port_entry) port_entries[port_func]++;
        else port_wbs[port_func]++;
      end
      if (u_cm_top.dma_txa_eop && port_entry)
        foreach (engine_funcs[i])
        if (engine_funcs[i] == port_func) begin
          engine_funcs.delete(i);
          break;
        end
    end
  end
end

function automatic int engine_count(int f);
  int count = 0;
  foreach (engine_funcs[i]) if (engine_funcs[i] == f) count++;
  return count;
endfunction

// Entries ahead of the oldest entry of f
function automatic int engine_depth(int f);
  foreach (engine_funcs[i]) if (engine_funcs[i] == f) return i;
  return -1;
endfunction

function automatic void engine_forget(int f);
  for (int i = engine_funcs.size() - 1; i >= 0; i--) if (engine_funcs[i] == f) engine_funcs.delete(i);
endfunction

task automatic wait_engine(int f, int count, int timeout, string what);
  longint start = vif.cycle;
  while (engine_count(f) < count && vif.cycle < start + timeout) @(posedge clk);
  check(engine_count(f) >= count, $sformatf(
        "%s: %0d entries of VF %0d in the ring engine after %0d cycles, %0d expected",
        what,
        engine_count(
            f
        ),
        f,
        timeout,
        count
        ));
endtask

// A beat of the function's write offered and refused for a while
task automatic wait_head_stalled(int f, int timeout, string what);
  longint start = vif.cycle;
  int stalled = 0;
  while (stalled < 64 && vif.cycle < start + timeout) begin
    @(posedge clk);
    if (u_cm_top.dma_txa_valid && !u_cm_top.txa_dma_ready && port_func == f) stalled++;
    else stalled = 0;
  end
  check(stalled >= 64, $sformatf("%s: no write of VF %0d waiting at the TX port", what, f));
endtask

// A ring with every slot written and the words of some entries to spare
task automatic refill_ring(int f, int words, string what);
  int slots = 1 << QUEUED_K;
  if (!host.ring[f].enable) begin
    ring[f].setup(QUEUED_K, 3);
    ring[f].program_msix();
    ring[f].enable();
  end
  wait_entries(f, ring[f].returned + slots - 1, 200000, what);
  repeat (500) @(posedge clk);
  top_up(f, words, what);
endtask

task automatic queued_drop_round(int offset, int release_after, string what,
                                 output longint latency, output int depth);
  int a = queued_f;
  int b = queued_head;
  int c = queued_fill;
  int slots = 1 << QUEUED_K;
  longint arrival;
  bit pending;

  // RINGS FULL, POOLS STOCKED
  refill_ring(a, CM_DMA_GRANT_WORDS, what);
  refill_ring(b, 8 * CM_DMA_GRANT_WORDS, what);
  refill_ring(c, 8 * CM_DMA_GRANT_WORDS, what);

  // HEAD BLOCKED
  // Eight free slots are more than four posted headers take, so an entry of
  // the filling VF then waits whole on the TX arbiter, and the head VF's
  // entry finds room for 4 of its 5 beats
  hold_posted(vif.cycle + 200000);
  doorbell_now(c, ring[c].returned + 8, arrival);
  wait_posted_spent(20000, what);
  wait_taken(c, 20000, what);
  doorbell_now(b, ring[b].returned + 8, arrival);
  wait_head_stalled(b, 20000, what);
  doorbell_now(a, ring[a].returned + 1, arrival);
  wait_engine(a, 1, 4000, what);
  repeat (offset) @(posedge clk);
  depth = engine_depth(a);
  pending = u_cm_top.txa_ctl_pending[a];
  check(depth > 0 && !pending, $sformatf(
        "%s: case not reached, VF %0d entry %0d deep, TX pending %b", what, a, depth, pending));

  // FLR
  fork
    flr(a, latency);
    begin
      repeat (release_after) @(posedge clk);
      release_posted();
    end
  join
  engine_forget(a);

  // NOTHING OF THE RESET VF REACHES THE HOST
  repeat (host.grace) @(posedge clk);
  no_posted_since(a, a, flr_start_at[a], what);
  expect_reset_state(a, what);

  // THE OTHER RINGS DRAIN
  wait_entries(b, ring[b].returned + slots - 1, 40000, what);
  wait_entries(c, ring[c].returned + slots - 1, 40000, what);
  $display("%s: VF %0d entry %0d deep behind VF %0d, flr_done after %0d", what, a, depth, b,
           latency);
endtask

task automatic test_flr_queued_drop(bit late);
  int offsets[] = '{0, 100, 400};
  int releases[] = late ? '{6000, 9000} : '{300, 1500, 3500};
  string name = late ? "flr_queued_drop_late" : "flr_queued_drop";
  string rows[$];
  longint worst = 0;

  // Four posted headers, so that a hold stops posted TLPs soon
  random_backpressure();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 64;
  $display("%s: posted credits 4 header 64 data instead", name);
  boot(late ? 16'h1200 : 16'h1100);
  for (int g = 1; g <= 8; g++) vif.msix_en[g] = 1'b1;
  wait_healthy(SRC_ALL, 20000);
  set_weight(queued_reader, 1);
  start_reading(queued_reader);

  foreach (releases[r])
  foreach (offsets[i]) begin
    longint latency;
    int depth;
    string what = $sformatf("%s offset %0d, release %0d", name, offsets[i], releases[r]);
    queued_drop_round(offsets[i], releases[r], what, latency, depth);
    rows.push_back($sformatf("%6d %6d %8d %8d", depth, offsets[i], releases[r], latency));
    if (latency > worst) worst = latency;
  end

  $display("%s:  depth offset  release flr_done", name);
  foreach (rows[i]) $display("%s: %s", name, rows[i]);
  $display("%s: longest FLR %0d cycles (bound 4000)", name, worst);
  quiesce(40000);
endtask

// REC_WB_MASTER_OFF
// Three VFs' rings are full but for one slot, with bus mastering off and an
// entry's words in each pool. The posted credits are held, and the status
// write-backs of rings shut down at once spend the headers, two of them
// left waiting in the TX arbiter. Bus mastering of the first VF returns, and
// its entry fills the arbiter's posted port. Bus mastering of the other two
// returns, so that their entries wait in the ring engine. Three posted
// headers then let the two write-backs and the first VF's entry go. The
// other two entries fill the port again, the second of them stopped part
// way, and the first VF's write-back, due once its entry has started, waits
// behind them in the engine. Bus mastering of the first VF goes off, which
// drops the write-back, and it is enqueued again once bus mastering returns.
// It reports one entry against a far threshold, so only the host model's
// threshold count, reached later, may raise vector 0.
localparam int MASTER_OFF_THRESH = 40;

int master_off_vfs[] = '{6, 2, 5};
int master_off_shut[] = '{1, 3, 4, 7, 8, 9};

task automatic master_off_round(int f, int g, int h, bit release_first, string what);
  int slots = 1 << QUEUED_K;
  int others[] = '{g, h};
  longint events;
  longint wbs;
  longint entries;
  longint start;
  int taken;
  int offered_wbs;

  // THREE RINGS FULL BUT FOR ONE SLOT
  ring[f].setup(QUEUED_K, MASTER_OFF_THRESH);
  ring[f].program_msix();
  ring[f].enable();
  foreach (others[i]) begin
    ring[others[i]].setup(QUEUED_K, 0);
    ring[others[i]].enable();
  end
  wait_entries(f, slots - 1, 200000, what);
  foreach (others[i]) wait_entries(others[i], slots - 1, 200000, what);
  repeat (500) @(posedge clk);
  top_up(f, CM_DMA_GRANT_WORDS, what);
  foreach (others[i]) top_up(others[i], CM_DMA_GRANT_WORDS, what);
  vif.bus_master_en[f] = 1'b0;
  foreach (others[i]) vif.bus_master_en[others[i]] = 1'b0;
  ring[f].doorbell(ring[f].returned + 1);
  foreach (others[i]) ring[others[i]].doorbell(ring[others[i]].returned + 1);
  settle_writes();
  events = host.msix[f].events[CM_VEC_THRESH];

  // CREDITS SPENT, FOUR BEATS LEFT IN THE TX ARBITER
  hold_posted(vif.cycle + 200000);
  foreach (master_off_shut[i]) begin
    int s = master_off_shut[i];
    ring[s].setup(6, 0);
    guest[s].reg_write(CM_RING_SIZE, 32'd5);
    ring[s].enable();
  end
  repeat (300) @(posedge clk);
  check(!posted_can_start(), $sformatf("%s: posted credits left after the shutdowns", what));

  // THE FIRST VF'S ENTRY FILLS THE PORT, THE OTHERS WAIT IN THE ENGINE
  wbs = host.ring[f].stat_wbs;
  entries = host.ring[f].entries;
  taken = port_entries[f];
  offered_wbs = port_wbs[f];
  vif.bus_master_en[f] = 1'b1;
  start = vif.cycle;
  while (port_entries[f] == taken && vif.cycle < start + 4000) @(posedge clk);
  foreach (others[i]) vif.bus_master_en[others[i]] = 1'b1;
  start = vif.cycle;
  while ((engine_count(g) == 0 || engine_count(h) == 0) && vif.cycle < start + 4000)
    @(posedge clk);
  repeat (100) @(posedge clk);

  // WRITE-BACK QUEUED BEHIND THE OTHER ENTRIES
  for (int n = 0; n < 3; n++) begin
    return_one_held();
    repeat (100) @(posedge clk);
  end
  repeat (200) @(posedge clk);
  check(host.ring[f].entries == entries + 1 && port_wbs[f] == offered_wbs &&
            u_cm_top.u_dma.wb_queued[f-1] && u_cm_top.dma_txa_valid && !u_cm_top.txa_dma_ready,
        $sformatf(
        "%s: case not reached, %0d entries of VF %0d sent, %0d write-backs taken, %s queued, port %s",
        what,
        host.ring[f].entries - entries,
        f,
        port_wbs[f] - offered_wbs,
        u_cm_top.u_dma.wb_queued[f-1] ? "one" : "none",
        u_cm_top.dma_txa_valid && !u_cm_top.txa_dma_ready ? "waiting" : "not waiting"
        ));

  // BUS MASTERING OFF, THEN BACK
  vif.bus_master_en[f] = 1'b0;
  repeat (300) @(posedge clk);
  if (release_first) begin
    release_posted();
    repeat (600) @(posedge clk);
    vif.bus_master_en[f] = 1'b1;
  end else begin
    vif.bus_master_en[f] = 1'b1;
    repeat (300) @(posedge clk);
    release_posted();
  end
  repeat (2000) @(posedge clk);
  check(host.ring[f].stat_wbs > wbs, $sformatf("%s: no write-back after bus mastering returned",
                                               what));
  check(host.msix[f].messages[CM_VEC_THRESH] == events, $sformatf(
        "%s: %0d vector 0 messages for %0d threshold events, %0d entries counted of %0d",
        what,
        host.msix[f].messages[CM_VEC_THRESH],
        host.msix[f].events[CM_VEC_THRESH],
        host.ring[f].thresh_count,
        MASTER_OFF_THRESH
        ));

  // THE RING GOES ON TO ITS THRESHOLD
  // Every vector 0 message must answer a threshold event of the host model
  fork
    ring[f].run(vif.cycle + 100000);
  join_none
  wait_messages(f, CM_VEC_THRESH, events + 1, 100000, what);
  ring[f].running = 0;
  wait_entries(f, ring[f].returned + slots - 1, 40000, what);
  repeat (2000) @(posedge clk);
  ring_counts(f, what);
  $display("%s: %0d write-backs after bus mastering returned, %0d vector 0 messages in all",
           what, host.ring[f].stat_wbs - wbs, host.msix[f].messages[CM_VEC_THRESH]);
  ring[f].disable_ring();
  foreach (others[i]) ring[others[i]].disable_ring();
  foreach (master_off_shut[i]) ring[master_off_shut[i]].disable_ring();
  repeat (host.grace) @(posedge clk);
endtask

task automatic test_wb_master_off();
  random_backpressure();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 64;
  $display("wb_master_off: posted credits 4 header 64 data instead");
  boot(16'h1300);
  foreach (master_off_vfs[i]) vif.msix_en[master_off_vfs[i]] = 1'b1;
  wait_healthy(SRC_ALL, 20000);
  for (int round = 0; round < 4; round++) begin
    int f = master_off_vfs[round%3];
    int g = master_off_vfs[(round+1)%3];
    int h = master_off_vfs[(round+2)%3];
    bit release_first = round >= 2;
    master_off_round(f, g, h, release_first, $sformatf(
                     "wb_master_off VF %0d behind VFs %0d and %0d, credits back %s bus mastering",
                     f,
                     g,
                     h,
                     release_first ? "before" : "after"
                     ));
  end
  quiesce(40000);
endtask

// REC_TAKEN_HELD
// Posted and non-posted credits are held for 10,000 cycles while an FLR, a
// bus mastering fall and an ATS enable fall each meet a TLP of their function
// that the TX arbiter has taken and holds. The FLR ends within 4,000 cycles,
// and none of the TLPs held reaches the host, also after the credits return.
// A withdrawn message stays pending and is sent once bus mastering returns,
// and an invalidate queued behind a withdrawn translated write completes.
localparam int HELD_CYCLES = 10000;

bit np_hold;
longint np_hold_until;

always @(posedge clk) begin
  if (np_hold)
    foreach (ctrl.returns[i])
    if ((ctrl.returns[i].kind == CRED_NPH || ctrl.returns[i].kind == CRED_NPD) &&
        ctrl.returns[i].due < np_hold_until)
      ctrl.returns[i].due = np_hold_until;
end

task automatic release_np();
  np_hold = 0;
  foreach (ctrl.returns[i])
    if (ctrl.returns[i].kind == CRED_NPH || ctrl.returns[i].kind == CRED_NPD)
      ctrl.returns[i].due = vif.cycle + ctrl.return_min;
endtask

// A TLP of the function whose first beat the TX arbiter took, not sent for
// 300 cycles
task automatic wait_taken(int f, int timeout, string what);
  longint start = vif.cycle;
  int held = 0;
  while (held < 300 && vif.cycle < start + timeout) begin
    @(posedge clk);
    held = u_cm_top.txa_ctl_pending[f] ? held + 1 : 0;
  end
  check(held >= 300, $sformatf("%s: no TLP of VF %0d waiting in the TX arbiter", what, f));
endtask

// Memory writes of the function from a cycle on. Invalidate completions are
// messages without data, which the host model logs as well.
task automatic no_writes_since(int f, longint cycle, string what);
  int late = 0;
  foreach (host.log[i])
  if (host.log[i].func == f && host.log[i].cycle >= cycle && host.log[i].payload.size() > 0)
    late++;
  check(late == 0, $sformatf(
        "%s: %0d memory writes of VF %0d at or after cycle %0d", what, late, f, cycle));
endtask

// A translation request of the function waiting on the TX arbiter's
// request port
function automatic bit request_waiting(int f);
  return u_cm_top.u_txa.head_valid[4] && u_cm_top.u_txa.head_func[24+:6] == 6'(f);
endfunction

task automatic test_taken_held();
  int fa = 1;  // FLR, with a ring entry
  int fb = 2;  // bus mastering, with a vector 1 message
  int fc = 3;  // bus mastering, with a ring entry
  int fd = 4;  // ATS enable, with a translation request
  int fe = 5;  // bus mastering, with a translated entry and an invalidate behind it
  bit [31:0] value;
  longint latency;
  longint start;
  longint at;
  longint requests;
  longint entries;
  xlat_page_t page;
  cm_xlat_inval inv;
  string what;
  ctrl.credit_inf[CRED_PH]  = 0;
  ctrl.credit_inf[CRED_PD]  = 0;
  ctrl.credit_inf[CRED_NPH] = 0;
  ctrl.credit_init[CRED_PH] = 8;
  ctrl.credit_init[CRED_PD] = 256;
  ctrl.credit_init[CRED_NPH] = 1;
  boot(16'h1300);
  for (int g = 1; g <= 8; g++) vif.msix_en[g] = 1'b1;
  agent.latency_min = 20;
  agent.latency_max = 100;
  agent.u_pct = 0;
  agent.inval_mask = '0;
  wait_healthy(SRC_ALL, 20000);

  // FLR WITH A RING ENTRY HELD
  what = "taken_held FLR";
  start_ring(fa, 6, 1000);
  wait_entries(fa, 4, 40000, what);
  hold_posted(vif.cycle + 1000000);
  wait_posted_spent(20000, what);
  wait_taken(fa, 20000, what);
  ring[fa].running = 0;
  at = vif.cycle + 1;
  fork
    flr(fa, latency);
    begin
      repeat (HELD_CYCLES) @(posedge clk);
      release_posted();
    end
  join
  $display("%s: VF %0d flr_done after %0d cycles with posted credits held", what, fa, latency);
  repeat (2000) @(posedge clk);
  no_posted_since(fa, fa, at, what);
  expect_reset_state(fa, what);

  // BUS MASTERING OFF WITH A MESSAGE AND A RING ENTRY HELD
  // A ring entry spends the posted credits and waits. A size that shuts the
  // other ring down then queues a write-back behind it, with the vector 1
  // message to follow. Posted headers are granted one at a time until the
  // write-back has gone, and the message then waits.
  what = "taken_held bus mastering";
  start_ring(fc, 6, 1000);
  wait_entries(fc, 4, 40000, what);
  hold_posted(vif.cycle + 1000000);
  wait_posted_spent(20000, what);
  wait_taken(fc, 20000, what);
  ring[fb].program_msix();
  ring[fb].setup(6, 1000);
  guest[fb].reg_write(CM_RING_SIZE, 32'd5);
  ring[fb].enable();
  wait_taken(fb, 20000, what);
  for (int n = 0; n < 8 && host.ring[fb].stat_wbs == 0; n++) begin
    return_one_held();
    repeat (200) @(posedge clk);
  end
  check(host.ring[fb].stat_wbs == 1, $sformatf("%s: VF %0d shutdown write-back not sent", what, fb));
  wait_taken(fb, 4000, what);
  wait_taken(fc, 40000, what);
  ring[fc].running = 0;
  at = vif.cycle + 1;
  entries = host.ring[fc].entries;
  vif.bus_master_en[fb] = 1'b0;
  vif.bus_master_en[fc] = 1'b0;
  repeat (HELD_CYCLES) @(posedge clk);
  release_posted();
  repeat (2000) @(posedge clk);
  no_posted_since(fb, fc, at, what);
  read_reg(fb, CM_PBA_LO, value);
  check(value[1], $sformatf("%s: VF %0d vector 1 not pending after its message was withdrawn (PBA %h)",
                            what, fb, value));
  vif.bus_master_en[fb] = 1'b1;
  vif.bus_master_en[fc] = 1'b1;
  wait_messages(fb, 1, 1, 4000, what);
  ring[fc].running = 1;
  fork
    ring[fc].run(vif.cycle + 10000000);
  join_none
  wait_entries(fc, entries + 4, 40000, what);

  // ATS ENABLE FALLING WITH A TRANSLATION REQUEST HELD
  // One non-posted header covers the ring's first page. An invalidate of it
  // makes the ring ask again, and that request waits.
  what = "taken_held ATS enable";
  np_hold = 1;
  np_hold_until = vif.cycle + 1000000;
  vif.ats_en[fd] = 1'b1;
  start_ring(fd, 8, 1000);
  wait_entries(fd, 4, 40000, what);
  page = agent.ring_page(fd, host.ring[fd].entries);
  void'(agent.invalidate(fd, page, 0, 0, 0));
  start = vif.cycle;
  while (!request_waiting(fd) && vif.cycle < start + 80000) @(posedge clk);
  repeat (200) @(posedge clk);
  check(request_waiting(fd), $sformatf("%s: no request of VF %0d waiting", what, fd));
  at = vif.cycle + 1;
  requests = agent.requests_of[fd];
  vif.ats_en[fd] = 1'b0;
  repeat (HELD_CYCLES) @(posedge clk);
  release_np();
  repeat (2000) @(posedge clk);
  check(agent.requests_of[fd] == requests, $sformatf(
        "%s: %0d translation requests of VF %0d reached the host after ATS enable fell",
        what,
        agent.requests_of[fd] - requests,
        fd
        ));
  vif.ats_en[fd] = 1'b1;
  wait_entries(fd, host.ring[fd].entries + 8, 80000, what);

  // BUS MASTERING OFF WITH A TRANSLATED ENTRY HELD AND AN INVALIDATE BEHIND IT
  // The other rings stop first, so that the entry held is this ring's
  what = "taken_held translated entry";
  ring[fc].running = 0;
  ring[fd].running = 0;
  ring[fc].disable_ring();
  ring[fd].disable_ring();
  repeat (host.grace) @(posedge clk);
  vif.ats_en[fe] = 1'b1;
  start_ring(fe, 8, 1000);
  wait_entries(fe, 8, 80000, what);
  hold_posted(vif.cycle + 1000000);
  wait_posted_spent(20000, what);
  wait_taken(fe, 20000, what);
  ring[fe].running = 0;
  page = agent.ring_page(fe, host.ring[fe].entries);
  inv = agent.invalidate(fe, page, 0, 0, 0);
  repeat (300) @(posedge clk);
  at = vif.cycle + 1;
  vif.bus_master_en[fe] = 1'b0;
  repeat (HELD_CYCLES) @(posedge clk);
  release_posted();
  wait_invals(fe, 4000, what);
  repeat (2000) @(posedge clk);
  no_writes_since(fe, at, what);
  vif.bus_master_en[fe] = 1'b1;
  ring[fe].running = 1;
  fork
    ring[fe].run(vif.cycle + 10000000);
  join_none
  wait_entries(fe, host.ring[fe].entries + 8, 80000, what);

  quiesce(40000);
  ring_counts(fc, "taken_held VF 3");
  ring_counts(fd, "taken_held VF 4");
  ring_counts(fe, "taken_held VF 5");
endtask

// REC_FLR_READS_VF, REC_FLR_READS_REG, REC_FLR_READS_PF AND REC_FLR_READS_PF_VFS
// Reads of the reset function go on through the whole FLR, a new one sent as
// soon as one completes, so RX never goes quiet for the function. Either
// answer is taken from a request that arrives within 16 cycles of an edge.
localparam int FLR_EDGE_CYCLES = 16;
localparam int FLR_READS_VF = 6;
localparam int FLR_READS_REG_VF = 11;
localparam int FLR_READS_WAIT = 20000;

// Reads sent together stay two cycles apart on RX, so in each UR round trip
// of about 12 cycles there is a cycle with no completion of the function
// waiting to leave. Kept three cycles apart, one always waits.
localparam int FLR_READS_SPACING = 3;

typedef enum int {
  KEPT_MIXED,    // 16-DW and 2-DW window reads, FN_ID and FN_LEVEL
  KEPT_WINDOW,   // 16-DW and 2-DW window reads
  KEPT_REGISTER  // FN_ID and FN_LEVEL
} kept_mix_e;

bit kept_on[CM_NFUNC];
bit kept_ahead[CM_NFUNC];  // reads go ahead of other functions' waiting reads
cm_req kept_log[$];
longint kept_queued_at[$];  // cycle each read of kept_log entered the host queue
bit kept_watching;

// The host queue holds the reads of every function in one line, so with many
// readers a read waits there for tens of cycles. Reads of a function marked
// ahead are moved in front of the reads of unmarked functions.
function automatic void send_ahead(cm_req r);
  int at = 0;
  for (int i = ctrl.np_queue.size() - 1; i >= 0; i--) begin
    if (ctrl.np_queue[i] != r) continue;
    ctrl.np_queue.delete(i);
    while (at < ctrl.np_queue.size() && kept_ahead[ctrl.np_queue[at].func]) at++;
    ctrl.np_queue.insert(at, r);
    return;
  end
endfunction

// A read is sent no sooner than spacing cycles after the last one. Spacing
// only the first reads is not enough once window reads are in the mix, whose
// latencies differ, because the spread at flr_req is then left to the seed.
task automatic kept_loop(int f, kept_mix_e mix, int spacing);
  cm_req  r;
  longint last_sent = -1;
  while (kept_on[f]) begin
    int kind;
    guest[f].wait_slot();
    while (last_sent >= 0 && vif.cycle < last_sent + spacing) @(posedge clk);
    case (mix)
      KEPT_WINDOW: kind = $urandom_range(1);
      KEPT_REGISTER: kind = $urandom_range(3, 2);
      default: kind = $urandom_range(3);
    endcase
    case (kind)
      0: guest[f].window_read(CM_RD_MAX_DW, r);
      1: guest[f].window_read(2, r);
      2: guest[f].reg_read(CM_FN_ID, 1, r);
      default: guest[f].reg_read(CM_FN_LEVEL, 1, r);
    endcase
    last_sent = vif.cycle;
    if (kept_ahead[f]) send_ahead(r);
    kept_log.push_back(r);
    kept_queued_at.push_back(vif.cycle);
  end
endtask

task automatic keep_reads(int f, int count, kept_mix_e mix = KEPT_MIXED, int spacing = 0,
                          bit ahead = 0);
  guest[f].max_inflight = count;
  kept_on[f] = 1;
  kept_ahead[f] = ahead;
  fork
    automatic int g = f;
    automatic kept_mix_e m = mix;
    automatic int s = spacing;
    kept_loop(g, m, s);
  join_none
endtask

// Reads of f that have arrived and are not yet answered, counted each cycle
// while kept_watching is set, and the cycles they spent in the host queue
task automatic watch_kept(int f, string what);
  cm_req open[$];
  int next = 0;
  longint first = vif.cycle;
  longint cycles = 0;
  longint in_block_sum = 0;
  int empty = 0;
  int arrived = 0;
  longint waited = 0;
  while (kept_watching) begin
    int in_block = 0;
    @(negedge clk);
    for (; next < kept_log.size(); next++)
    if (kept_log[next].func == f) open.push_back(kept_log[next]);
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].done || open[i].dropped) open.delete(i);
      else if (open[i].arrival != 0) in_block++;
    end
    cycles++;
    in_block_sum += in_block;
    empty += in_block == 0;
  end
  foreach (kept_log[i]) begin
    cm_req r = kept_log[i];
    if (r.func != f || r.arrival < first || r.arrival >= vif.cycle) continue;
    arrived++;
    waited += r.arrival - kept_queued_at[i];
  end
  $display(
      "%s: function %0d had %0.2f reads in the block on average over %0d cycles from flr_req, none in %0d cycles, %0d reads arrived after %0.1f cycles in the host queue on average",
      what, f, real'(in_block_sum) / (cycles > 0 ? cycles : 1), cycles, empty, arrived,
      real'(waited) / (arrived > 0 ? arrived : 1));
endtask

function automatic int kept_outstanding(int f);
  return ctrl.inflight(guest[f].rid);
endfunction

// Inside a PF FLR the reset of each VF ends on its own, and the VF answers
// normally from then on, so the VFs take either answer until flr_req falls
task automatic edge_window(int f, bit on, bit with_vfs = 1);
  ref_model.flr_either[f] = on;
  if (f == 0 && with_vfs) for (int g = 1; g < CM_NFUNC; g++) ref_model.flr_either[g] = on;
endtask

function automatic bit reset_covers(int f, int g);
  return g == f || f == 0;
endfunction

// Reads that surely arrived before flr_req and were not answered when it rose
function automatic int open_before(int f, longint start, ref cm_req reads[$]);
  reads.delete();
  foreach (kept_log[i]) begin
    cm_req r = kept_log[i];
    if (reset_covers(f, r.func) && r.arrival != 0 && r.arrival < start - FLR_EDGE_CYCLES &&
        !r.done)
      reads.push_back(r);
  end
  return reads.size();
endfunction

// FLR with the reads going on. If flr_done is late, the reads are stopped and
// the wait goes on, so that the log shows whether they were holding it.
task automatic flr_under_reads(int f, string what, output longint latency,
                               output bit finished);
  cm_req open[$];
  int open_count;
  int unanswered = 0;
  int dirty;
  longint start;
  longint stopped_at = -1;
  if (f == 0) cut_pools(0, CM_NVF);
  else cut_pools(f, f);
  edge_window(f, 1);
  repeat (FLR_EDGE_CYCLES) @(posedge clk);
  ref_model.flr_begin(f);
  vif.flr_req[f] <= 1'b1;
  @(posedge clk);
  start = vif.cycle;
  flr_start_at[f] = start;
  open_count = open_before(f, start, open);
  $display("%s: flr_req[%0d] at cycle %0d, %0d reads of the reset functions open", what, f, start,
           open_count);

  // RESET RUNNING
  kept_watching = 1;
  fork
    watch_kept(f, what);
  join_none
  while (!vif.flr_done[f] && vif.cycle < start + FLR_READS_WAIT) begin
    @(posedge clk);
    if (vif.cycle == start + FLR_EDGE_CYCLES) edge_window(f, 0, 0);
  end
  latency = vif.cycle - start;
  kept_watching = 0;
  check(vif.flr_done[f] && latency <= 4000, $sformatf(
        "%s: flr_done[%0d] %s %0d cycles after flr_req with reads kept outstanding, limit 4000",
        what,
        f,
        vif.flr_done[f] ? "rose" : "still low",
        latency
        ));
  if (!vif.flr_done[f]) begin
    foreach (kept_on[g]) kept_on[g] = 0;
    stopped_at = vif.cycle;
    while (!vif.flr_done[f] && vif.cycle < stopped_at + FLR_READS_WAIT) @(posedge clk);
    $display("%s: reads stopped at cycle %0d, flr_done[%0d] %s %0d cycles later", what,
             stopped_at, f, vif.flr_done[f] ? "rose" : "still low", vif.cycle - stopped_at);
    latency  = vif.cycle - start;
    finished = vif.flr_done[f];
    if (!finished) return;
  end
  finished = 1;
  flr_done_at[f] = vif.cycle;

  // STATE AT FLR_DONE
  foreach (open[i]) unanswered += !open[i].done;
  check(unanswered == 0, $sformatf(
        "%s: %0d of %0d reads open at flr_req unanswered at flr_done", what, unanswered,
        open_count));
  dirty = pool_nonzero(f);
  check(dirty == 0, $sformatf(
        "%s: pool of function %0d holds %0d nonzero words at flr_done", what, f, dirty));
  $display("%s: flr_done[%0d] after %0d cycles (limit 4000), %0d reads outstanding to it", what,
           f, latency, kept_outstanding(f));

  // FALL
  // flr_req is held a little past flr_done, which the handshake allows
  edge_window(f, 1);
  repeat (FLR_EDGE_CYCLES) @(posedge clk);
  flr_expected[f] = 1;
  vif.flr_req[f] <= 1'b0;
  ref_model.flr_end(f);
  repeat (2) @(posedge clk);
  check(!vif.flr_done[f], $sformatf("%s: flr_done[%0d] still high a cycle after flr_req fell",
                                    what, f));
  flr_expected[f] = 0;
  repeat (FLR_EDGE_CYCLES - 1) @(posedge clk);
  edge_window(f, 0);
endtask

// A VF's own reset ends once, so no read of it is refused after one that it
// answered. The earliest and latest cycle, counted from flr_req, at which a VF
// answered again are given back.
task automatic check_vf_resets(longint start, longint fall, string what, output longint first,
                               output longint last);
  first = -1;
  last  = -1;
  for (int g = 1; g <= CM_NVF; g++) begin
    longint last_refused = -1;
    longint first_kept = -1;
    foreach (kept_log[i]) begin
      cm_req r = kept_log[i];
      if (r.func != g || !r.done || r.arrival <= start + FLR_EDGE_CYCLES ||
          r.arrival >= fall - FLR_EDGE_CYCLES)
        continue;
      if (r.cpl_status == CM_CPL_UR) begin
        if (r.arrival > last_refused) last_refused = r.arrival;
      end else if (first_kept < 0 || r.arrival < first_kept) first_kept = r.arrival;
    end
    check(first_kept < 0 || last_refused <= first_kept + FLR_EDGE_CYCLES, $sformatf(
          "%s: VF %0d answered a read that arrived at cycle %0d, then refused one that arrived at %0d",
          what,
          g,
          first_kept,
          last_refused
          ));
    if (first_kept < 0) continue;
    if (first < 0 || first_kept - start < first) first = first_kept - start;
    if (first_kept - start > last) last = first_kept - start;
  end
endtask

// Four reads to the reset function, and with_vfs two to each odd VF as well
task automatic test_flr_reads(string what, int f, kept_mix_e mix, int spacing = 0,
                              bit with_vfs = 0);
  bit pf = f == 0;
  int readers[$];
  int sent;
  int answered = 0;
  int during = 0;
  int refused = 0;
  int reset_flags = 0;
  longint latency = -1;
  longint fall;
  bit finished;
  boot(pf ? 16'h1500 : 16'h1400);
  wait_healthy(SRC_ALL, 20000);
  readers.push_back(f);
  if (with_vfs) for (int g = 1; g <= CM_NVF; g += 2) readers.push_back(g);

  // READS IN A STEADY STATE
  // The PF's reads are sent ahead of the VFs', so that its four wait in the
  // block rather than in the host queue behind the VF reads
  foreach (readers[i])
    if (readers[i] == f) keep_reads(f, 4, mix, spacing, with_vfs);
    else keep_reads(readers[i], 2);
  repeat (3000) @(posedge clk);
  check(kept_outstanding(f) >= 3, $sformatf(
        "%s: %0d reads outstanding to function %0d before the FLR", what, kept_outstanding(f), f));

  flr_under_reads(f, what, latency, finished);

  // READS GO ON AFTER THE FLR
  if (kept_on[f]) repeat (3000) @(posedge clk);
  foreach (kept_on[g]) kept_on[g] = 0;
  wait_idle(8000);
  sent = kept_log.size();
  fall = flr_done_at[f] + FLR_EDGE_CYCLES;
  foreach (kept_log[i]) begin
    cm_req r = kept_log[i];
    answered += r.done;
    if (reset_covers(f, r.func) && r.arrival > flr_start_at[f] + FLR_EDGE_CYCLES &&
        (!finished || r.arrival < fall - FLR_EDGE_CYCLES)) begin
      during++;
      refused += r.done && r.cpl_status == CM_CPL_UR;
    end
    if (r.done && r.label == "window read" && r.len >= 2 && r.header_dw[CM_EH_RESET])
      reset_flags++;
  end
  if (with_vfs && finished) begin
    longint first;
    longint last;
    check_vf_resets(flr_start_at[0], fall, what, first, last);
    if (first < 0) $display("%s: every VF read during the FLR refused", what);
    else
      $display("%s: VFs answering again from %0d to %0d cycles after flr_req", what, first, last);
  end
  check(answered == sent, $sformatf("%s: %0d of %0d reads answered", what, answered, sent));
  check(during > 0, $sformatf("%s: no read of a reset function arrived during the FLR", what));
  $display(
      "%s: %0d reads sent, %0d answered, %0d arrived during the FLR and %0d of those got UR, %0d window reads ended with the reset flag",
      what, sent, answered, during, refused, reset_flags);
endtask
