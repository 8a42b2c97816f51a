// COMMON SETUP
task automatic expect_status(int f, bit [2:0] cause, string what);
  bit [31:0] value;
  repeat (host.grace + 20) @(posedge clk);
  read_reg(f, CM_RING_STATUS, value);
  check(value == {28'd0, cause, 1'b0}, $sformatf(
        "%s: VF %0d RING_STATUS %h, expected cause %0d", what, f, value, cause));
endtask

task automatic set_cap(int f, int blocks, int weight = 8);
  write_reg(0, CM_POOL_CFG + 16'(4 * f), (32'(blocks) << CM_POOL_CFG_CAP_LO) | 32'(weight));
endtask

// RING_BASIC
// One VF through three sizes, each with its own threshold
task automatic test_ring_basic();
  int f = 3;
  int sizes[3] = '{6, 9, 12};
  int thresholds[3] = '{8, 3, 20};
  boot(16'h0100);
  ring_credits();
  vif.msix_en[f] = 1'b1;
  wait_healthy(4'hF, 20000);
  ring[f].program_msix();
  traffic_on = 1;
  fork
    register_loop(f, 300);
  join_none

  for (int phase = 0; phase < 3; phase++) begin
    longint stop = vif.cycle + 25000;
    longint previous = host.msix[f].messages[0];
    ring[f].high = phase == 1;
    ring[f].setup(sizes[phase], thresholds[phase]);
    ring[f].enable();
    ring[f].run(stop);
    check(host.ring[f].entries >= 20, $sformatf(
          "ring_basic: size 2^%0d wrote %0d entries", sizes[phase], host.ring[f].entries));
    check(host.msix[f].messages[0] > previous, $sformatf(
          "ring_basic: no threshold message at size 2^%0d", sizes[phase]));
    $display("ring_basic: size 2^%0d threshold %0d: %0d entries, %0d reported, %0d doorbells",
             sizes[phase], thresholds[phase], host.ring[f].entries, host.ring[f].reported,
             ring[f].doorbells);
    if (phase < 2) begin
      ring[f].disable_ring();
      repeat (host.grace + 100) @(posedge clk);
    end
  end

  // A pool filled while bus mastering is off makes the ring ready for many
  // entries in a row, so write-backs come every 8 entries
  ring[f].disable_ring();
  repeat (host.grace + 100) @(posedge clk);
  vif.bus_master_en[f] = 1'b0;
  ring[f].setup(10, 8);
  ring[f].enable();
  wait_level(f, 256, 60000);
  vif.bus_master_en[f] = 1'b1;
  ring[f].run(vif.cycle + 10000);
  check(host.ring[f].largest_report == CM_WB_ENTRIES, $sformatf(
        "ring_basic: at most %0d entries per write-back in a burst", host.ring[f].largest_report));
  quiesce(20000);
  ring_counters(f);
endtask

// RING_FULL
// The driver holds its doorbell until the ring is full
task automatic test_ring_full();
  int f = 5;
  bit [31:0] value;
  longint full;
  boot(16'h0200);
  ring_credits();
  vif.msix_en[f] = 1'b1;
  wait_healthy(4'hF, 20000);
  ring[f].program_msix();
  ring[f].setup(6, 16);
  ring[f].enable();
  full = ring[f].returned + 63;

  for (int round = 0; round < 3; round++) begin
    longint mark;
    wait_entries(f, full, 60000, "filling");
    repeat (4000) @(posedge clk);
    check(host.ring[f].entries == full, $sformatf(
          "ring_full: %0d entries with room for %0d", host.ring[f].entries, full));
    check(host.ring[f].reported == full, $sformatf(
          "ring_full: last write-back reports %0d of %0d entries", host.ring[f].reported, full));
    read_reg(f, CM_RING_PROD, value);
    check(value == full % 64, $sformatf(
          "ring_full: RING_PROD %0d at full, expected %0d", value, full % 64));
    $display("ring_full: round %0d full at %0d entries, cycle %0d", round, full, vif.cycle);

    // Part of the ring first, then the rest
    mark = ring[f].returned + 10;
    ring[f].doorbell(mark);
    wait_entries(f, full + 10, 20000, "after a doorbell");
    ring[f].doorbell(host.ring[f].reported);
    full = ring[f].returned + 63;
  end
  check(host.full_stops >= 3, $sformatf("ring_full: %0d full stops seen", host.full_stops));
  quiesce(20000);
  ring_counters(f);
endtask

// RING_SHUTDOWN
task automatic test_ring_shutdown();
  bit [31:0] value;
  boot(16'h0300);
  ring_credits();
  for (int f = 2; f <= 8; f++) vif.msix_en[f] = 1'b1;
  wait_healthy(4'hF, 20000);
  for (int f = 2; f <= 8; f++) ring[f].program_msix();

  // Doorbell index of 2^k or more
  ring[2].setup(7, 0);
  ring[2].enable();
  wait_entries(2, 4, 20000, "before the bad index");
  write_reg(2, CM_RING_CONS, 32'd200);
  expect_status(2, CM_CAUSE_DOORBELL, "index of 2^k or more");
  wait_messages(2, CM_VEC_RING_ERR, 1, 4000, "index of 2^k or more");

  // Doorbell beyond the producer, after a fresh enable
  ring[2].disable_ring();
  repeat (host.grace) @(posedge clk);
  ring[2].setup(8, 0);
  ring[2].enable();
  wait_entries(2, 4, 20000, "before the doorbell past the producer");
  write_reg(2, CM_RING_CONS, 32'((host.ring[2].consumed + 128) % 256));
  expect_status(2, CM_CAUSE_DOORBELL, "doorbell past the producer");
  wait_messages(2, CM_VEC_RING_ERR, 2, 4000, "doorbell past the producer");

  // Base not aligned to the ring size
  ring[4].setup(8, 0);
  write_reg(4, CM_RING_BASE_LO, ring[4].base[31:0] + 32'h1C0);
  ring[4].enable();
  expect_status(4, CM_CAUSE_BASE, "misaligned base");
  wait_messages(4, CM_VEC_RING_ERR, 1, 4000, "misaligned base");
  check(host.ring[4].entries == 0, "ring_shutdown: entries from a ring with a misaligned base");

  // Sizes below and above the range
  ring[5].setup(6, 0);
  write_reg(5, CM_RING_SIZE, 32'd5);
  ring[5].enable();
  expect_status(5, CM_CAUSE_SIZE, "size 5");
  ring[5].disable_ring();
  write_reg(5, CM_RING_SIZE, 32'd15);
  read_reg(5, CM_RING_SIZE, value);
  check(value == 15, $sformatf("ring_shutdown: RING_SIZE reads %0d after a write of 15", value));
  ring[5].enable();
  expect_status(5, CM_CAUSE_SIZE, "size 15");
  wait_messages(5, CM_VEC_RING_ERR, 2, 4000, "sizes out of range");

  // A shut-down ring may still count as enabled for refill, so the driver
  // clears the enable as it would after reading the status
  for (int f = 2; f <= 5; f++) if (f != 3) ring[f].disable_ring();

  // After a disable bit 0 reads clear and the cause stays, also when the
  // enable is cleared again or was never set
  expect_status(2, CM_CAUSE_DOORBELL, "disabled after a doorbell shutdown");
  expect_status(4, CM_CAUSE_BASE, "disabled after a base shutdown");
  write_reg(4, CM_RING_CTRL, 32'h0);
  write_reg(3, CM_RING_CTRL, 32'h0);
  expect_status(4, CM_CAUSE_BASE, "enable cleared twice");
  expect_status(3, CM_CAUSE_NONE, "enable cleared on a ring never enabled");
  expect_status(5, CM_CAUSE_SIZE, "disabled after a size shutdown");

  // Writes while enabled: base and size ignored, write-back address moved
  ring[6].setup(9, 8);
  ring[6].enable();
  fork
    ring[6].run(vif.cycle + 30000);
  join_none
  wait_entries(6, 8, 20000, "before the writes while enabled");
  write_reg(6, CM_RING_BASE_LO, 32'h5550_0000);
  write_reg(6, CM_RING_SIZE, 32'd10);
  read_reg(6, CM_RING_BASE_LO, value);
  check(value == ring[6].base[31:0], $sformatf("ring_shutdown: RING_BASE_LO %h while enabled", value
        ));
  read_reg(6, CM_RING_SIZE, value);
  check(value == 9, $sformatf("ring_shutdown: RING_SIZE %0d while enabled", value));
  ring[6].wb = ring[6].wb_address(1);
  write_reg(6, CM_RING_WB_LO, ring[6].wb[31:0]);
  wait_entries(6, host.ring[6].entries + 16, 40000, "after the write-back move");
  check(host.ring[6].wb_addr == ring[6].wb, $sformatf(
        "ring_shutdown: write-backs still at %h, moved to %h", host.ring[6].wb_addr, ring[6].wb));

  // A doorbell while disabled is kept until the enable clears it
  ring[8].setup(6, 0);
  write_reg(8, CM_RING_CONS, 32'd100);
  read_reg(8, CM_RING_CONS, value);
  check(value == 100, $sformatf(
        "ring_shutdown: RING_CONS %0d after a doorbell while disabled", value));
  ring[8].enable();
  read_reg(8, CM_RING_CONS, value);
  check(value == 0, $sformatf("ring_shutdown: RING_CONS %0d after the enable", value));
  wait_entries(8, 4, 20000, "after a doorbell while disabled");
  ring[8].disable_ring();

  // Disable while streaming: nothing after the writes already taken
  ring[7].setup(10, 4);
  ring[7].enable();
  fork
    ring[7].run(vif.cycle + 20000);
  join_none
  wait_entries(7, 12, 20000, "before the disable");
  ring[7].disable_ring();
  settle_writes();
  repeat (2 * host.grace) @(posedge clk);
  read_reg(7, CM_RING_CTRL, value);
  check(value == 0, $sformatf("ring_shutdown: RING_CTRL %h after the disable", value));
  expect_status(7, CM_CAUSE_NONE, "disabled in traffic");

  quiesce(20000);
  for (int f = 2; f <= 8; f++) if (f != 3) ring_counters(f);
  read_reg(2, CM_RING_SHUTDOWNS, value);
  check(value == 2, $sformatf("ring_shutdown: VF 2 RING_SHUTDOWNS %0d, expected 2", value));
  read_reg(5, CM_RING_SHUTDOWNS, value);
  check(value == 2, $sformatf("ring_shutdown: VF 5 RING_SHUTDOWNS %0d, expected 2", value));
endtask

// RING_MIXED
// Half of the VFs ring-fed and half reading, register traffic, bus
// mastering switched off and on again on some ring VFs
task automatic test_ring_mixed();
  longint run_cycles = 150000;
  longint stop;
  int rings = 0;
  bit fed[CM_NFUNC];
  int toggled[$];
  void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
  boot($urandom());
  ring_credits();
  ctrl.err_ready_pct = $urandom_range(100, 50);
  for (int s = 0; s < CM_NSRC; s++) begin
    noise.source[s].valid_pct = $urandom_range(100, 70);
    noise.source[s].one_permille = $urandom_range(550, 450);
  end
  wait_healthy(4'hF, 30000);
  for (int f = 1; f <= CM_NVF; f++) begin
    fed[f] = $urandom_range(1);
    vif.msix_en[f] = $urandom_range(3) != 0;
  end

  // Readers on low weights, so that the rings see enough entropy to wrap,
  // fill and pass their thresholds
  for (int f = 1; f <= CM_NVF; f++) begin
    int weight = fed[f] ? CM_WEIGHT_MAX : $urandom_range(3, 1);
    guest[0].reg_write(CM_POOL_CFG + 16'(4 * f),
                       (32'(CM_CAP_DEF) << CM_POOL_CFG_CAP_LO) | 32'(weight));
  end

  traffic_on = 1;
  stop = vif.cycle + run_cycles;
  for (int f = 1; f <= CM_NVF; f++) begin
    if (fed[f]) begin
      int k = $urandom_range(
          1
      ) ? $urandom_range(
          8, CM_RING_K_MIN
      ) : $urandom_range(
          CM_RING_K_MAX, CM_RING_K_MIN
      );
      int thresh = $urandom_range(
          3
      ) == 0 ? 0 : $urandom_range(
          3
      ) == 0 ? $urandom_range(
          40, 1
      ) : $urandom_range(
          8, 1
      );

      // Every size at least once when there are enough rings
      if (rings <= CM_RING_K_MAX - CM_RING_K_MIN) k = CM_RING_K_MIN + rings;
      rings++;
      ring[f].high = $urandom_range(1);
      ring[f].gap_min = $urandom_range(200, 10);
      ring[f].gap_max = ring[f].gap_min + $urandom_range(3000);
      ring[f].return_pct = $urandom_range(100, 20);
      ring[f].program_msix($urandom_range(4) == 0, $urandom_range(4) == 0);
      ring[f].setup(k, thresh);
      $display("ring_mixed: VF %0d ring 2^%0d threshold %0d, doorbells every %0d to %0d cycles", f,
               k, thresh, ring[f].gap_min, ring[f].gap_max);
    end
  end
  for (int f = 1; f <= CM_NVF; f++) begin
    if (fed[f]) begin
      ring[f].enable();
      fork
        automatic int g = f;
        ring_loop(g, stop);
      join_none
      if ($urandom_range(3) == 0) begin
        fork
          automatic int g = f;
          read_loop(g, 2, 16, 600);
        join_none
      end
      if (toggled.size() < 2 || $urandom_range(5) == 0) toggled.push_back(f);
    end else begin
      fork
        automatic int g = f;
        read_loop(g, 1, 16, 200);
      join_none
    end
    if ($urandom_range(3) == 0) begin
      fork
        automatic int g = f;
        register_loop(g, 400);
      join_none
    end
  end

  // Bus mastering off for a while on a few ring VFs
  foreach (toggled[i]) begin
    fork
      automatic int g = toggled[i];
      begin
        repeat ($urandom_range(run_cycles / 2, 1000)) @(posedge clk);
        vif.bus_master_en[g] = 1'b0;
        $display("ring_mixed: VF %0d bus mastering off at cycle %0d", g, vif.cycle);
        repeat ($urandom_range(6000, 1000)) @(posedge clk);
        vif.bus_master_en[g] = 1'b1;
      end
    join_none
  end

  while (vif.cycle < stop) @(posedge clk);
  repeat (8000) @(posedge clk);
  quiesce(30000);
  for (int f = 1; f <= CM_NVF; f++) if (fed[f]) ring_counters(f);
endtask

// RING_THROUGHPUT
// Every VF ring-fed from reset; ring entry bytes counted over the window
task automatic test_ring_throughput();
  longint window = 200000;
  longint start;
  longint stop;
  longint bytes[CM_NFUNC];
  longint total = 0;
  int misses = 0;
  int worst_vf = 0;
  real worst_blocks = 0.0;
  real entry_blocks = real'(CM_ENTRY_BYTES) / CM_BLOCK_BYTES;
  real bits_per_cycle;
  void'($value$plusargs("WINDOW=%d", window));
  set_sideband(1, CM_NVF, 16'h3000, 16'h0004, 16'h0001);
  for (int s = 0; s < CM_NSRC; s++) begin
    noise.source[s].valid_pct = 100;
    noise.source[s].burst_permille = 0;
  end
  ctrl.tx_ready_pct = 95;
  start_env();
  apply_reset(20);
  start = vif.cycle - 1;
  stop  = start + window;
  for (int f = 1; f <= CM_NVF; f++) begin
    ring[f].gap_min = 50;
    ring[f].gap_max = 300;
    ring[f].setup(10, 0);
  end
  for (int f = 1; f <= CM_NVF; f++) begin
    ring[f].enable();
    fork
      automatic int g = f;
      ring_loop(g, stop);
    join_none
  end
  while (vif.cycle < stop) @(posedge clk);

  foreach (bytes[f]) bytes[f] = 0;
  foreach (host.log[i]) begin
    cm_host_write w = host.log[i];
    if (w.kind == HOST_ENTRY && w.cycle >= start && w.cycle < stop) bytes[w.func] += 64;
  end
  foreach (ref_model.window_log[i]) begin
    cm_expect e = ref_model.window_log[i];
    if (e.seen && e.first_cycle >= start && e.first_cycle < stop) bytes[e.req.func] += e.bytes;
  end
  foreach (bytes[f]) total += bytes[f];
  bits_per_cycle = 8.0 * total / window;
  $display(
      "ring_throughput: %0d bytes in %0d cycles from reset, %0.4f bits per cycle (target 0.95)",
      total, window, bits_per_cycle);
  check(bits_per_cycle >= 0.95, $sformatf(
        "ring throughput %0.4f bits per cycle, below 0.95", bits_per_cycle));

  // Equal weights, so every VF's share is a 32nd. A share needs 66.7 blocks
  // before one entry of two blocks stays within 3%, but every share must end
  // within one entry.
  $display("ring_throughput:  VF  share  delivered  blocks off  error %%");
  for (int f = 1; f <= CM_NVF; f++) begin
    real share = real'(total) / CM_NVF / CM_BLOCK_BYTES;
    real got = real'(bytes[f]) / CM_BLOCK_BYTES;
    real error = share > 0 ? 100.0 * (got - share) / share : 0.0;
    real size = error < 0 ? -error : error;
    real off = got - share;
    real off_size = off < 0 ? -off : off;
    $display("ring_throughput: %3d %6.1f %10.1f %11.2f %8.2f%s", f, share, got, off, error,
             size > 3.0 ? "  miss" : "");
    if (size > 3.0) misses++;
    if (share >= entry_blocks / 0.03)
      check(size <= 3.0, $sformatf("VF %0d: %0.1f blocks against a share of %0.1f", f, got, share));
    if (off_size > worst_blocks) begin
      worst_blocks = off_size;
      worst_vf = f;
    end
    check(off_size <= entry_blocks, $sformatf(
          "VF %0d: %0.1f blocks against a share of %0.1f, %0.2f blocks off (bound one entry, %0.1f blocks)",
          f, got, share, off, entry_blocks));
  end
  $display("ring_throughput: %0d of %0d VFs outside 3%% of their share", misses, CM_NVF);
  $display("ring_throughput: largest deviation %0.2f blocks (VF %0d), bound %0.1f blocks",
           worst_blocks, worst_vf, entry_blocks);
  quiesce(30000);
endtask

// MSIX_TABLE
task automatic table_entry(int f, int v, bit [63:0] addr, bit [31:0] data, bit mask);
  bit [15:0] entry = CM_REGION_MSIX + 16'(v * CM_MSIX_ENTRY_BYTES);
  guest[f].reg_write(entry + CM_MSIX_ADDR_LO, addr[31:0], 4'hF, 2, addr[63:32], 4'hF);
  guest[f].reg_write(entry + CM_MSIX_DATA, data);
  guest[f].reg_write(entry + CM_MSIX_CTRL, {31'd0, mask});
  settle_writes();
endtask

task automatic read_table(int f);
  cm_req r;
  for (int v = 0; v < 2; v++) begin
    bit [15:0] entry = CM_REGION_MSIX + 16'(v * CM_MSIX_ENTRY_BYTES);
    guest[f].reg_read(entry, 2, r);
    guest[f].reg_read(entry + CM_MSIX_DATA, 1, r);
    guest[f].reg_read(entry + CM_MSIX_CTRL, 1, r);
  end
  guest[f].reg_read(CM_PBA_LO, 2, r);
  wait_done(r, 4000);
endtask

function automatic bit [31:0] last_message(int f);
  for (int i = host.log.size() - 1; i >= 0; i--)
  if (host.log[i].kind == HOST_MESSAGE && host.log[i].func == f) return host.log[i].payload[0];
  return 0;
endfunction

task automatic pba(int f, output bit [31:0] value);
  read_reg(f, CM_PBA_LO, value);
endtask

// A ring enabled with a bad size shuts down at once, which makes a vector 1 event
task automatic ring_error_event(int f);
  ring[f].disable_ring();
  write_reg(f, CM_RING_SIZE, 32'd4);
  ring[f].enable();
  repeat (host.grace) @(posedge clk);
endtask

task automatic test_msix_table();
  int f = 7;
  bit [31:0] value;
  longint latency;
  cm_req r;
  boot(16'h0400);
  ring_credits();
  wait_healthy(4'hF, 20000);

  // Reset values, byte enables, 2-DW accesses, PBA writes
  read_table(0);
  read_table(f);
  guest[f].reg_write(CM_REGION_MSIX + CM_MSIX_ADDR_LO, 32'h1234_5677, 4'b0101);
  guest[f].reg_write(CM_REGION_MSIX + CM_MSIX_DATA, 32'hA5A5_5A5A, 4'b1000);
  guest[f].reg_write(CM_REGION_MSIX + 16'h10 + CM_MSIX_CTRL, 32'hFFFF_FFFE);
  guest[f].reg_write(CM_PBA_LO, 32'hFFFF_FFFF, 4'hF, 2, 32'hFFFF_FFFF, 4'hF);
  settle_writes();
  read_table(f);
  guest[f].reg_read(CM_REGION_MSIX + 16'h20, 1, r);
  guest[f].reg_read(CM_PBA_LO + 16'h8, 1, r);
  wait_done(r, 4000);

  // Vector 1 masked: the event stays pending until the unmask
  ring[f].program_msix(1, 1);
  settle_writes();
  vif.msix_en[f] = 1'b1;
  ring[f].setup(8, 0);
  ring_error_event(f);
  pba(f, value);
  check(value == 32'h2, $sformatf("msix_table: PBA %h with vector 1 masked and pending", value));
  check(host.msix[f].messages[1] == 0, "msix_table: message while the vector was masked");

  // The message is built from the table as it is at the unmask
  guest[f].reg_write(CM_REGION_MSIX + CM_MSIX_ENTRY_BYTES + CM_MSIX_DATA, 32'h6D5A_0001);
  ring[f].set_mask(1, 0);
  wait_messages(f, 1, 1, 2000, "unmasked");
  check(last_message(f) == 32'h6D5A_0001, $sformatf(
        "msix_table: message data %h, table rewritten to 6D5A0001 while pending", last_message(f)));
  repeat (50) @(posedge clk);
  pba(f, value);
  check(value == 0, $sformatf("msix_table: PBA %h after the message", value));

  // Function mask
  vif.msix_fmask[f] = 1'b1;
  ring_error_event(f);
  pba(f, value);
  check(value == 32'h2, $sformatf("msix_table: PBA %h under the function mask", value));
  vif.msix_fmask[f] = 1'b0;
  wait_messages(f, 1, 2, 2000, "function mask cleared");

  // MSI-X disabled
  vif.msix_en[f] = 1'b0;
  ring_error_event(f);
  check(host.msix[f].messages[1] == 2, "msix_table: message with MSI-X disabled");
  vif.msix_en[f] = 1'b1;
  wait_messages(f, 1, 3, 2000, "MSI-X enabled");

  // Bus mastering off: neither the write-back nor the message leaves
  vif.bus_master_en[f] = 1'b0;
  ring_error_event(f);
  check(host.msix[f].messages[1] == 3, "msix_table: message with bus mastering off");
  vif.bus_master_en[f] = 1'b1;
  wait_messages(f, 1, 4, 4000, "bus mastering on");

  // Threshold messages on vector 0
  ring[f].set_mask(0, 0);
  ring[f].disable_ring();
  ring[f].setup(7, 2);
  ring[f].enable();
  fork
    ring[f].run(vif.cycle + 20000);
  join_none
  wait_messages(f, 0, 3, 20000, "threshold of 2 entries");
  ring[f].running = 0;
  repeat (1000) @(posedge clk);
  read_reg(f, CM_FN_MSGS, value);
  check(value == host.msix[f].total(), $sformatf(
        "msix_table: FN_MSGS %0d, host received %0d", value, host.msix[f].total()));

  // FLR returns the table, the PBA and FN_MSGS to reset values
  ring[f].disable_ring();
  repeat (host.grace) @(posedge clk);
  flr(f, latency);
  read_table(f);
  read_reg(f, CM_FN_MSGS, value);
  check(value == 0, $sformatf("msix_table: FN_MSGS %0d after FLR", value));
  read_reg(f, CM_REGION_MSIX + CM_MSIX_CTRL, value);
  check(value == 1, $sformatf("msix_table: vector control %h after FLR", value));

  // PF vector 0: the startup events are pending, then a source fails
  table_entry(0, CM_VEC_HEALTH, 64'hFEE0_0000, 32'h5000_0000, 0);
  table_entry(0, CM_VEC_ERROR, 64'h0000_0042_FEE0_0010, 32'h5000_0001, 0);
  vif.msix_en[0] = 1'b1;
  wait_messages(0, CM_VEC_HEALTH, 1, 2000, "source events pending since startup");
  write_reg(0, CM_SRC_EVENT, 32'hF);
  repeat (500) @(posedge clk);
  value = host.msix[0].messages[0];
  noise.source[1].stuck = 1;
  wait_messages(0, CM_VEC_HEALTH, value + 1, 20000, "source 1 failing");
  noise.source[1].stuck = -1;

  // PF vector 1: an error record goes to the overflow bits of a full queue
  ctrl.err_ready_pct = 0;
  repeat (20) @(posedge clk);
  for (int i = 0; i < CM_ERRQ_DEPTH + 3; i++) guest[2].bad_request(BAD_UNMAPPED);
  wait_idle(8000);
  wait_messages(0, CM_VEC_ERROR, 1, 4000, "error queue overflow");
  ctrl.err_ready_pct = 100;
  repeat (500) @(posedge clk);
  read_reg(0, CM_FN_MSGS, value);
  check(value == host.msix[0].total(), $sformatf(
        "msix_table: PF FN_MSGS %0d, host received %0d", value, host.msix[0].total()));
  quiesce(10000);
endtask

// RING_DED
// The pool of the VF fills while bus mastering is off, a double error is
// placed in the first entry's words, and the ring then starts
task automatic test_ring_ded();
  int f = 6;
  bit [31:0] value;
  longint start;
  boot(16'h0500);
  ring_credits();
  ctrl.ded_possible = 1;
  ctrl.expect_internal(f, CM_ERR_CORR_INT, 1);
  ref_model.ded_expected[f] = 1;
  vif.msix_en[f] = 1'b1;
  wait_healthy(4'hF, 20000);
  set_cap(f, CM_CAP_MIN_RING);
  ring[f].program_msix();
  ring[f].setup(7, 8);
  vif.bus_master_en[f] = 1'b0;
  ring[f].enable();

  wait_level(f, 32, 40000);
  pool_flip(f / CM_BANK_FUNCS, pool_addr(f, 5), 39'h00_0000_0201);
  host.ded_discard(f);
  check(host.ring[f].entries == 0, "ring_ded: entries with bus mastering off");
  vif.bus_master_en[f] = 1'b1;
  fork
    ring[f].run(vif.cycle + 30000);
  join_none
  wait_entries(f, 10, 30000, "after the double error");
  quiesce(20000);
  ring_counters(f);
  read_reg(f, CM_FN_DED, value);
  check(value == 1, $sformatf("ring_ded: FN_DED %0d", value));
  read_reg(0, CM_POOL_DED, value);
  check(value == 1, $sformatf("ring_ded: POOL_DED %0d", value));
  read_reg(f, CM_RING_DISCARDS, value);
  check(value == 1, $sformatf("ring_ded: RING_DISCARDS %0d", value));
endtask

// RING_MIN_CAP
// Caps of 2 and 3 blocks, below what a ring needs
task automatic test_ring_min_cap();
  int vfs[2] = '{9, 10};
  longint stop;
  longint last_entry[CM_NFUNC];
  longint longest[CM_NFUNC];
  boot(16'h0600);
  ring_credits();
  wait_healthy(4'hF, 20000);
  set_cap(9, CM_CAP_MIN);
  set_cap(10, 3);
  stop = vif.cycle + 50000;
  foreach (vfs[i]) begin
    ring[vfs[i]].setup(8, 0);
    ring[vfs[i]].enable();
    last_entry[vfs[i]] = vif.cycle;
    longest[vfs[i]] = 0;
    fork
      automatic int g = vfs[i];
      ring_loop(g, stop);
    join_none
  end

  while (vif.cycle < stop) begin
    longint seen[CM_NFUNC];
    foreach (vfs[i]) seen[vfs[i]] = host.ring[vfs[i]].entries;
    @(posedge clk);
    foreach (vfs[i]) begin
      int g = vfs[i];
      if (host.ring[g].entries != seen[g]) last_entry[g] = vif.cycle;
      if (vif.cycle - last_entry[g] > longest[g]) longest[g] = vif.cycle - last_entry[g];
    end
  end
  foreach (vfs[i]) begin
    int g = vfs[i];
    $display("ring_min_cap: VF %0d %0d entries, longest gap %0d cycles", g, host.ring[g].entries,
             longest[g]);
    check(host.ring[g].entries >= 30, $sformatf(
          "ring_min_cap: VF %0d wrote %0d entries", g, host.ring[g].entries));
    check(longest[g] < 8000, $sformatf("ring_min_cap: VF %0d stalled for %0d cycles", g, longest[g]
          ));
  end
  quiesce(20000);
  foreach (vfs[i]) ring_counters(vfs[i]);
endtask

// RING_ZEROIZE
// Zeroize and FLR while rings stream, with a reader beside them
task automatic test_ring_zeroize();
  int f = 11;
  int g = 12;
  int reader = 13;
  bit [31:0] value;
  longint latency;
  longint previous;
  boot(16'h0700);
  ring_credits();
  ctrl.ded_possible = 0;
  wait_healthy(4'hF, 20000);
  vif.msix_en[f] = 1'b1;
  vif.msix_en[g] = 1'b1;
  for (int v = f; v <= g; v++) begin
    ring[v].program_msix();
    ring[v].setup(9, 8);
    ring[v].enable();
    fork
      automatic int h = v;
      ring_loop(h, vif.cycle + 200000);
    join_none
  end
  traffic_on = 1;
  fork
    read_loop(reader, 2, 16, 300);
  join_none
  wait_entries(f, 12, 30000, "before zeroize");

  // Zeroize of the ring VF alone, then of every pool
  cut_pools(f, f);
  write_reg(0, CM_POOL_ZERO, (32'h1 << CM_POOL_ZERO_GO) | 32'(f));
  do read_reg(0, CM_POOL_ZERO, value); while (value[CM_POOL_ZERO_BUSY]);
  previous = host.ring[f].entries;
  wait_entries(f, previous + 6, 20000, "after zeroize of its pool");

  // A zeroize sets the reset flag of a read waiting on the pool, which the
  // reference model allows only for FLR, so the reader pauses
  traffic_on = 0;
  wait_idle(8000);
  cut_pools(0, CM_NVF);
  write_reg(0, CM_POOL_ZERO, (32'h1 << CM_POOL_ZERO_GO) | (32'h1 << CM_POOL_ZERO_ALL));
  do read_reg(0, CM_POOL_ZERO, value); while (value[CM_POOL_ZERO_BUSY]);
  previous = host.ring[f].entries;
  wait_entries(f, previous + 6, 20000, "after zeroize of every pool");
  traffic_on = 1;
  fork
    read_loop(reader, 2, 16, 300);
  join_none

  // FLR of the other ring VF while it streams
  wait_entries(g, 10, 20000, "before FLR");
  ring[g].running = 0;
  expect_line($sformatf("CUT %0d %0d %0d", ctrl.epoch, g, vif.cycle));
  flr(g, latency);
  $display("ring_zeroize: FLR of VF %0d took %0d cycles", g, latency);
  foreach (ring_regs[i]) read_reg(g, ring_regs[i], value);
  read_reg(g, CM_RING_CTRL, value);
  check(value == 0, $sformatf("ring_zeroize: RING_CTRL %h after FLR", value));
  read_reg(g, CM_RING_SIZE, value);
  check(value == 6, $sformatf("ring_zeroize: RING_SIZE %h after FLR", value));
  read_reg(g, CM_RING_ENTRIES, value);
  check(value == 0, $sformatf("ring_zeroize: RING_ENTRIES %h after FLR", value));
  read_table(g);
  previous = host.ring[f].entries;
  wait_entries(f, previous + 6, 20000, "after FLR of the other VF");

  quiesce(20000);
  ring_counters(f);

  // PF FLR under a streaming ring, then the ring programmed again
  for (int s = 0; s < CM_NSRC; s++) noise.source[s].valid_pct = 100;
  ring[f].running = 1;
  fork
    ring_loop(f, vif.cycle + 200000);
  join_none
  previous = host.ring[f].entries;
  wait_entries(f, previous + 4, 30000, "before the PF FLR");
  ring[f].running = 0;
  cut_pools(0, CM_NVF);
  flr(0, latency);
  $display("ring_zeroize: PF FLR took %0d cycles", latency);
  foreach (ring_regs[i]) read_reg(f, ring_regs[i], value);
  read_reg(f, CM_RING_CTRL, value);
  check(value == 0, $sformatf("ring_zeroize: VF %0d RING_CTRL %h after the PF FLR", f, value));
  ring[f].setup(7, 8);
  ring[f].enable();
  fork
    ring_loop(f, vif.cycle + 200000);
  join_none
  wait_entries(f, 6, 30000, "after the PF FLR");

  // No entry of zero words
  foreach (host.log[i]) begin
    cm_host_write w = host.log[i];
    int zeros = 0;
    if (w.kind != HOST_ENTRY) continue;
    foreach (w.payload[d]) if (w.payload[d] == 0) zeros++;
    check(zeros < 2, $sformatf(
          "ring_zeroize: VF %0d entry %0d holds %0d zero words", w.func, w.index, zeros));
  end
  quiesce(20000);
  ring_counters(f);
endtask

// RING_STRESS
// Pools filled while bus mastering is off, few posted credits, and bus
// mastering dropped often, so that staged and unsent writes are dropped
task automatic test_ring_stress();
  longint stop;
  boot(16'h0900);
  ctrl.credit_inf[CRED_PH] = 0;
  ctrl.credit_inf[CRED_PD] = 0;
  ctrl.credit_init[CRED_PH] = 2;
  ctrl.credit_init[CRED_PD] = 8;
  ctrl.return_min = 10;
  ctrl.return_max = 80;
  ctrl.tx_ready_pct = 45;
  wait_healthy(4'hF, 20000);
  for (int f = 1; f <= 8; f++) begin
    vif.msix_en[f] = 1;
    vif.bus_master_en[f] = 0;
    ring[f].program_msix();
    ring[f].setup(6, $urandom_range(4, 1));
    ring[f].gap_min = 5;
    ring[f].gap_max = 60;
    ring[f].enable();
  end
  repeat (60000) @(posedge clk);
  stop = vif.cycle + 80000;
  for (int f = 1; f <= 8; f++) begin
    vif.bus_master_en[f] = 1;
    fork
      automatic int g = f;
      ring_loop(g, stop);
      begin
        while (vif.cycle < stop - 10000) begin
          repeat ($urandom_range(2000, 200)) @(posedge clk);
          vif.bus_master_en[g] = 0;
          repeat ($urandom_range(300, 10)) @(posedge clk);
          vif.bus_master_en[g] = 1;
        end
      end
    join_none
  end
  traffic_on = 1;
  for (int f = 1; f <= 8; f++) begin
    fork
      automatic int g = f;
      register_loop(g, 300);
    join_none
  end
  while (vif.cycle < stop) @(posedge clk);
  repeat (2000) @(posedge clk);
  quiesce(40000);
  for (int f = 1; f <= 8; f++) ring_counters(f);
endtask

// WRITE-BACK WATCH
// Follows one VF through the host log and judges each write-back against
// the entries that arrived before it
int watch_next[CM_NFUNC];  // next host log item to look at
longint watch_arrived[CM_NFUNC];  // entries since the enable
longint watch_reported[CM_NFUNC];  // entries the last write-back reported
int watch_between[CM_NFUNC];  // entries since the last write-back
longint watch_wbs[CM_NFUNC];  // write-backs since reset
longint watch_thresh_msgs[CM_NFUNC];  // vector 0 messages since reset
int watch_most_between[CM_NFUNC];
bit watch_strict[CM_NFUNC];  // count rules apply, nothing dropped

function automatic void watch_restart(int f);
  watch_next[f] = host.log.size();
  watch_arrived[f] = 0;
  watch_reported[f] = 0;
  watch_between[f] = 0;
endfunction

function automatic void watch_write_back(int f, cm_host_write w);
  int slots = 1 << ring[f].k;
  bit [31:0] index = w.payload.size() > 0 ? w.payload[0] : 32'hFFFF_FFFF;
  bit [31:0] status = w.payload.size() > 1 ? w.payload[1] : 0;
  bit shutdown = !status[0] && status[3:1] != 0;
  longint count;
  string where = $sformatf("%s: VF %0d write-back %0d", test_name, f, watch_wbs[f]);
  watch_wbs[f]++;

  // Producer index between the last report and the entries received
  count = watch_reported[f] + ((longint'(index) - watch_reported[f]) % slots + slots) % slots;
  check(index < slots && count <= watch_arrived[f], $sformatf(
        "%s reports producer %0d, %0d entries received, %0d reported before",
        where,
        index,
        watch_arrived[f],
        watch_reported[f]
        ));
  if (!shutdown)
    check(count > watch_reported[f], $sformatf(
          "%s reports producer %0d, no entry beyond the last report", where, index));

  if (watch_strict[f]) begin
    check(watch_between[f] > 0 || shutdown, $sformatf(
          "%s arrived with no entry since the write-back before it", where));
    check(watch_between[f] <= CM_WB_ENTRIES, $sformatf(
          "%s follows %0d entries", where, watch_between[f]));
    check(count - watch_reported[f] <= CM_WB_ENTRIES, $sformatf(
          "%s reports %0d new entries", where, count - watch_reported[f]));
  end
  if (watch_between[f] > watch_most_between[f]) watch_most_between[f] = watch_between[f];
  if (index < slots && count <= watch_arrived[f]) watch_reported[f] = count;
  watch_between[f] = 0;
endfunction

task automatic watch_ring(int f);
  forever begin
    @(posedge clk);
    while (watch_next[f] < host.log.size()) begin
      cm_host_write w = host.log[watch_next[f]];
      watch_next[f]++;
      if (w.func != f) continue;
      case (w.kind)
        HOST_ENTRY: begin
          watch_arrived[f]++;
          watch_between[f]++;
        end
        HOST_WRITE_BACK: watch_write_back(f, w);
        HOST_MESSAGE: if (w.index == CM_VEC_THRESH) watch_thresh_msgs[f]++;
        default: ;
      endcase
    end
  end
endtask

task automatic start_watch(int f);
  watch_restart(f);
  fork
    automatic int g = f;
    watch_ring(g);
  join_none
endtask

// Returns reported entries, never so many that the ring can pass budget
bit driver_paused;

task automatic capped_driver(int f, longint budget, longint stop_cycle);
  while (vif.cycle < stop_cycle && ring[f].running) begin
    longint target;
    repeat ($urandom_range(300, 20)) @(posedge clk);
    if (driver_paused || !ring[f].running) continue;
    target = host.ring[f].reported;
    if (target > budget - (1 << ring[f].k) + 1) target = budget - (1 << ring[f].k) + 1;
    if (target > ring[f].returned) ring[f].doorbell(target);
  end
endtask

// An entry held on the TX port has been taken, so its write-back waits behind it
function automatic bit entry_on_port(int f);
  bit [15:0] rid = vif.tx_data[63:48];
  bit [63:0] addr = {32'd0, vif.tx_data[95:66], 2'b00};
  bit [63:0] limit = ring[f].base + (64'd64 << ring[f].k);
  if (!vif.tx_valid || !vif.tx_sop || rid != ref_model.rid_of(f)) return 0;
  if (vif.tx_data[29]) addr = {vif.tx_data[95:64], vif.tx_data[127:98], 2'b00};
  return addr >= ring[f].base && addr < limit;
endfunction

// RING_WB_DROP
// Bus mastering dropped while TX is stalled behind a ring entry, first with
// no threshold and then with one the ring never reaches
task automatic test_ring_wb_drop();
  int vfs[2] = '{4, 6};
  int thresholds[2] = '{0, 1000};
  longint budgets[2] = '{64'd1 << 40, 900};
  int held_entries = 0;
  int stalls = 0;
  bit [31:0] value;
  boot(16'h0400);
  ring_credits();
  wait_healthy(4'hF, 20000);
  foreach (vfs[i]) begin
    vif.msix_en[vfs[i]] = 1'b1;
    ring[vfs[i]].program_msix();
  end

  for (int phase = 0; phase < 2; phase++) begin
    longint stop = vif.cycle + 90000;
    foreach (vfs[i]) begin
      int f = vfs[i];
      ring[f].setup(7, thresholds[phase]);
      if (phase == 0) start_watch(f);
      else watch_restart(f);
      ring[f].enable();
      fork
        automatic int g = f;
        automatic longint budget = budgets[phase];
        capped_driver(g, budget, stop);
      join_none
    end

    // Stall until an entry of the chosen VF is held on the port, then drop
    // bus mastering while its write-back waits behind it
    while (vif.cycle < stop - 15000) begin
      int f = vfs[$urandom_range(1)];
      int ready_pct = ctrl.tx_ready_pct;
      int hold;
      longint start;
      repeat ($urandom_range(1500, 300)) @(posedge clk);

      // Doorbells wait too, because a non-posted one needs a completion
      driver_paused = 1;
      ctrl.tx_ready_pct = 0;
      repeat (2) @(posedge clk);
      start = vif.cycle;
      while (!vif.tx_valid && vif.cycle < start + 3000) @(posedge clk);
      stalls++;
      if (entry_on_port(f)) begin
        held_entries++;

        // A long stall fills the posted queue, so that the write-back stays
        // in the engine where bus mastering off must drop it
        hold = $urandom_range(1) ? $urandom_range(300, 20) : $urandom_range(8000, 2000);
        repeat (hold) @(posedge clk);
        vif.bus_master_en[f] = 1'b0;
        repeat ($urandom_range(400, 50)) @(posedge clk);
        vif.bus_master_en[f] = 1'b1;
        repeat ($urandom_range(100)) @(posedge clk);
      end
      ctrl.tx_ready_pct = ready_pct;
      driver_paused = 0;
    end
    while (vif.cycle < stop) @(posedge clk);

    // Counters with both rings stopped, so that no write-back races the reads
    foreach (vfs[i]) ring[vfs[i]].disable_ring();
    repeat (host.grace + 100) @(posedge clk);

    foreach (vfs[i]) begin
      int f = vfs[i];
      $display("%s: phase %0d VF %0d: %0d entries, %0d write-backs, at most %0d entries between",
               test_name, phase, f, watch_arrived[f], watch_wbs[f], watch_most_between[f]);
      if (phase > 0)
        check(watch_arrived[f] < thresholds[phase], $sformatf(
              "%s: VF %0d wrote %0d entries, threshold %0d",
              test_name,
              f,
              watch_arrived[f],
              thresholds[phase]
              ));
      check(watch_thresh_msgs[f] == 0 && host.msix[f].messages[0] == 0, $sformatf(
            "%s: VF %0d received %0d vector 0 messages in phase %0d",
            test_name,
            f,
            host.msix[f].messages[0],
            phase
            ));
      read_reg(f, CM_RING_MSGS, value);
      check(value == 0, $sformatf("%s: VF %0d RING_MSGS %0d", test_name, f, value));
      read_reg(f, CM_RING_WBS, value);
      check(value == watch_wbs[f], $sformatf(
            "%s: VF %0d RING_WBS %0d, %0d write-backs arrived", test_name, f, value, watch_wbs[f]));
    end
  end

  // A stall with nothing of the VF on the port proves nothing about the drop
  $display("%s: %0d stalls, %0d with an entry held on the port", test_name, stalls, held_entries);
  check(held_entries >= 10, $sformatf(
        "%s: only %0d of %0d stalls held an entry on the port", test_name, held_entries, stalls));
  quiesce(20000);
  foreach (vfs[i]) ring_counters(vfs[i]);
endtask

// RING_WB_COUNT
// A driver that returns a few entries at a time and sometimes pauses, with
// random TX backpressure, so the ring alternates between full and ready
task automatic test_ring_wb_count();
  int f = 5;
  int quiet_periods = 0;
  int ready_pct;
  bit tx_held = 0;
  longint stop;
  bit [31:0] value;
  boot(16'h0500);
  ring_credits();
  vif.msix_en[f] = 1'b1;
  wait_healthy(4'hF, 20000);
  ring[f].program_msix();
  ring[f].setup(6, 5);
  watch_strict[f] = 1;
  start_watch(f);
  ring[f].enable();
  stop = vif.cycle + 220000;

  fork
    while (vif.cycle < stop) begin
      repeat ($urandom_range(4000, 500)) @(posedge clk);
      if (!tx_held) ctrl.tx_ready_pct = $urandom_range(100, 15);
    end
  join_none

  while (vif.cycle < stop) begin
    longint reported;
    repeat ($urandom_range(600, 20)) @(posedge clk);

    // Quiet period, then a burst
    // The ring fills and its last write-back must report every entry
    if ($urandom_range(9) == 0) begin
      longint seen = host.log.size();
      longint last_change = vif.cycle;
      while (vif.cycle < last_change + 3000) begin
        @(posedge clk);
        if (host.log.size() != seen) begin
          seen = host.log.size();
          last_change = vif.cycle;
        end
      end
      quiet_periods++;
      check(watch_reported[f] == watch_arrived[f], $sformatf(
            "%s: quiet with %0d entries received, the last write-back reports %0d",
            test_name,
            watch_arrived[f],
            watch_reported[f]
            ));
      read_reg(f, CM_RING_PROD, value);
      check(value == watch_reported[f] % (1 << ring[f].k), $sformatf(
            "%s: RING_PROD %0d when quiet, the last write-back reports %0d",
            test_name,
            value,
            watch_reported[f] % (1 << ring[f].k)
            ));

      // A full ring takes no refill, so the entries are returned with TX
      // stalled and the pool fills while the engine waits for the port. The
      // run of ready entries that follows gets a write-back every 8.
      ready_pct = ctrl.tx_ready_pct;
      tx_held = 1;
      ctrl.tx_ready_pct = 0;
      if (host.ring[f].reported > ring[f].returned) ring[f].doorbell(host.ring[f].reported);
      repeat ($urandom_range(16000, 8000)) @(posedge clk);
      ctrl.tx_ready_pct = ready_pct;
      tx_held = 0;
      continue;
    end

    reported = host.ring[f].reported;
    if (reported > ring[f].returned)
      ring[f].doorbell(ring[f].returned + $urandom_range(
                       reported - ring[f].returned > 12 ? 12 : reported - ring[f].returned, 1));
  end

  $display("%s: %0d entries, %0d write-backs, %0d quiet periods, at most %0d entries between",
           test_name, watch_arrived[f], watch_wbs[f], quiet_periods, watch_most_between[f]);
  check(quiet_periods >= 3, $sformatf("%s: only %0d quiet periods", test_name, quiet_periods));
  check(watch_most_between[f] == CM_WB_ENTRIES, $sformatf(
        "%s: no run of %0d entries between write-backs", test_name, CM_WB_ENTRIES));
  check(watch_wbs[f] >= 100, $sformatf("%s: only %0d write-backs", test_name, watch_wbs[f]));
  ring[f].running = 0;
  quiesce(20000);
  ring_counters(f);
endtask

// A TLP of the VF held in the TX arbiter for 300 cycles
task automatic wait_taken(int f, int timeout, string what);
  longint start = vif.cycle;
  int held = 0;
  while (held < 300 && vif.cycle < start + timeout) begin
    @(posedge clk);
    held = u_cm_top.txa_ctl_pending[f] ? held + 1 : 0;
  end
  check(held >= 300, $sformatf("%s: no TLP of VF %0d waiting in the TX arbiter", what, f));
endtask

// RING_REENABLE_TAKEN
// An entry that the TX arbiter took and holds for posted credits meets a
// disable and an enable on a new base. The held entry still goes to its old
// slot, and the new ring starts at its own slot 0 with RING_PROD 0.
task automatic test_ring_reenable_taken();
  int f = 3;
  int k = 6;
  string what = "ring_reenable_taken";
  bit [63:0] old_base;
  bit [63:0] new_base;
  bit [63:0] old_slot;
  longint old_entries;
  longint enabled_at;
  int old_writes = 0;
  int fresh = 0;
  int misplaced = 0;
  int overreported = 0;
  bit [31:0] value;
  cm_req prod_read;

  // Three posted headers, none returned until the release
  random_backpressure();
  ctrl.credit_init[CRED_PH] = 3;
  ctrl.credit_init[CRED_PD] = 64;
  $display("%s: posted credits 3 header 64 data instead", what);
  hold_posted(64'd1 << 40);
  boot(16'h0300);
  wait_healthy(4'hF, 20000);

  // The pool fills first, so the next entry is ready when the credits run out
  vif.bus_master_en[f] = 1'b0;
  ring[f].setup(k, 0);
  ring[f].enable();
  wait_level(f, 96, 60000);
  vif.bus_master_en[f] = 1'b1;
  wait_entries(f, 3, 20000, what);
  wait_taken(f, 20000, what);
  old_entries = host.ring[f].entries;
  old_base = ring[f].base;
  old_slot = old_base + 64 * (old_entries % (1 << k));
  $display("%s: %0d entries arrived and the next is held in the TX arbiter, cycle %0d", what,
           old_entries, vif.cycle);

  // Disable, move the base and enable again with the entry still held. The
  // read waits behind the held entry, so it is judged after the release.
  ring[f].disable_ring();
  settle_writes();
  new_base = old_base + (64'd64 << k);
  write_reg(f, CM_RING_BASE_LO, new_base[31:0]);
  ring[f].base = new_base;
  ring[f].enable();
  enabled_at = vif.cycle;
  guest[f].reg_read(CM_RING_PROD, 1, prod_read);
  repeat (500) @(posedge clk);
  check(u_cm_top.txa_ctl_pending[f], $sformatf(
        "%s: the held TLP of VF %0d left the TX arbiter before the release", what, f));
  $display("%s: enabled at base %h in cycle %0d, posted credits released in cycle %0d", what,
           new_base, enabled_at, vif.cycle);
  release_posted();
  wait_done(prod_read, 4000);
  check(prod_read.first_dw == 0, $sformatf(
        "%s: RING_PROD %0d read after the enable", what, prod_read.first_dw));
  repeat (3000) @(posedge clk);
  ring[f].disable_ring();
  repeat (host.grace) @(posedge clk);

  // Every write of the VF since the enable, in arrival order
  foreach (host.log[i]) begin
    cm_host_write w = host.log[i];
    if (w.func != f || w.cycle < enabled_at) continue;
    if (w.payload.size() == 16 && w.addr == old_slot) begin
      old_writes++;
      $display("%s: held entry at %h in cycle %0d", what, w.addr, w.cycle);
      check(fresh == 0, $sformatf(
            "%s: held entry arrived after %0d entries of the new ring", what, fresh));
    end else if (w.payload.size() == 16) begin
      if (w.addr != new_base + 64 * fresh && misplaced++ == 0)
        check(0, $sformatf(
              "%s: entry %0d of the new ring at %h in cycle %0d, expected %h (slot %0d)",
              what, fresh, w.addr, w.cycle, new_base + 64 * fresh, fresh));
      fresh++;
    end else if (w.payload.size() == 2) begin
      if (w.payload[0] > fresh && overreported++ == 0)
        check(0, $sformatf(
              "%s: write-back in cycle %0d reports producer %0d, %0d entries of the new ring arrived",
              what, w.cycle, w.payload[0], fresh));
    end
  end
  $display("%s: %0d entries of the new ring, %0d misplaced, %0d write-backs ahead of them", what,
           fresh, misplaced, overreported);
  check(old_writes == 1, $sformatf(
        "%s: %0d writes to slot %0d of the old ring (%h)", what, old_writes,
        old_entries % (1 << k), old_slot));
  check(fresh > 0, $sformatf("%s: no entry of the new ring", what));
  read_reg(f, CM_RING_PROD, value);
  check(value == fresh % (1 << k), $sformatf(
        "%s: RING_PROD %0d after the new ring wrote %0d entries", what, value, fresh));
  quiesce(20000);
  ring_counters(f);
endtask

// RING_DOORBELL_AT_ENABLE
// A doorbell outside the occupied range right behind the enable: in the
// second DW of the same write, in the next TLP and some cycles later
task automatic doorbell_after_enable(int f, int how, bit [31:0] index, string what);
  bit [31:0] value;
  vif.msix_en[f] = 1'b1;
  ring[f].program_msix();
  ring[f].setup(6, 0);
  settle_writes();
  ring[f].running = 1;
  case (how)
    0: begin
      cm_req r = guest[f].make(REQ_MWR, CM_RING_CTRL, 2, "register write");
      r.data[0] = 32'h1;
      r.data[1] = index;
      guest[f].send(r);
      settle_writes();
      $display("%s: VF %0d header beat taken in cycle %0d", what, f, r.arrival);
    end
    1: begin
      guest[f].reg_write(CM_RING_CTRL, 32'h1);
      guest[f].reg_write(CM_RING_CONS, index);
    end
    default: begin
      write_reg(f, CM_RING_CTRL, 32'h1);
      repeat (20) @(posedge clk);
      guest[f].reg_write(CM_RING_CONS, index);
    end
  endcase
  settle_writes();
  expect_status(f, CM_CAUSE_DOORBELL, what);
  wait_messages(f, CM_VEC_RING_ERR, 1, 4000, what);
  read_reg(f, CM_RING_SHUTDOWNS, value);
  check(value == 1, $sformatf("%s: VF %0d RING_SHUTDOWNS %0d, expected 1", what, f, value));
  read_reg(f, CM_RING_CONS, value);
  $display("%s: VF %0d RING_CONS %0d, %0d entries, %0d write-backs", what, f, value,
           host.ring[f].entries, host.ring[f].stat_wbs);
  ring[f].disable_ring();
endtask

task automatic test_ring_doorbell_at_enable();
  boot(16'h0300);
  ring_credits();
  wait_healthy(4'hF, 20000);
  doorbell_after_enable(2, 0, 40, "2-DW write, consumer 40 past the producer");
  doorbell_after_enable(4, 0, 100, "2-DW write, consumer 100 of 64 slots");
  doorbell_after_enable(5, 1, 40, "doorbell in the next TLP");
  doorbell_after_enable(6, 2, 40, "doorbell 20 cycles after the enable");
  quiesce(20000);
  for (int f = 2; f <= 6; f++) if (f != 3) ring_counters(f);
endtask
