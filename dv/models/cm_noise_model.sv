class cm_noise_source;
  int              index;
  int              valid_pct;  // chance of a valid sample per cycle, 0 for a silent source
  int              one_permille;  // bias: chance of a one
  int              stuck;  // -1 free, else the value the source is stuck at
  int              burst_permille;  // chance per sample that a repetition burst starts
  int              burst_min;
  int              burst_max;

  // Burst and window state
  int              burst_left;
  bit              last_bit;
  longint          samples;
  bit     [1023:0] window;
  int              fill;
  int              faults;  // injected samples in the window
  string           fault_runs;  // offset+length of each injected run in the window
  int              fault_start;
  int              run_length;
  bit              run_bit;
  int              longest_run;

  function new(int index);
    this.index = index;
    valid_pct = 100;
    one_permille = 500;
    stuck = -1;
    burst_min = 20;
    burst_max = 40;
    restart();
  endfunction

  function void restart();
    samples = 0;
    fill = 0;
    faults = 0;
    burst_left = 0;
    fault_start = -1;
    fault_runs = "";
    run_length = 0;
    longest_run = 0;
  endfunction

  function bit next_sample(output bit injected);
    bit value;
    injected = 0;
    if (stuck >= 0) begin
      injected = 1;
      return stuck[0];
    end
    if (burst_left > 0) begin
      burst_left--;
      injected = 1;
      return last_bit;
    end
    if (burst_permille > 0 && $urandom_range(999) < burst_permille) begin
      burst_left = $urandom_range(burst_max, burst_min) - 1;
      injected   = 1;
      return last_bit;
    end
    value = $urandom_range(999) < one_permille;
    last_bit = value;
    return value;
  endfunction
endclass

// Drives src_bit and src_valid and logs every aligned window
class cm_noise_model;
  virtual cm_top_if vif;
  cm_noise_source   source                                                                [CM_NSRC];
  int               log_fd;
  int               epoch;
  int               quiet_cycles;  // valid held low after reset so the count starts known
  longint           windows_logged;

  function new(virtual cm_top_if vif, string log_name);
    this.vif = vif;
    for (int s = 0; s < CM_NSRC; s++) source[s] = new(s);
    log_fd = $fopen(log_name, "w");
    quiet_cycles = 16;
  endfunction

  function bit [3:0] silent_mask();
    bit [3:0] mask;
    for (int s = 0; s < CM_NSRC; s++) mask[s] = source[s].valid_pct == 0;
    return mask;
  endfunction

  function void close_fault_run(cm_noise_source src);
    if (src.fault_start < 0) return;
    src.fault_runs = {
      src.fault_runs, $sformatf("%0d+%0d,", src.fault_start, src.fill - src.fault_start)
    };
    src.fault_start = -1;
  endfunction

  function void record(cm_noise_source src, bit value, bit injected);
    if (injected && src.fault_start < 0) src.fault_start = src.fill;
    if (!injected) close_fault_run(src);
    src.window[1023-src.fill] = value;
    src.fill++;
    if (injected) src.faults++;
    if (src.run_length > 0 && value == src.run_bit) src.run_length++;
    else begin
      src.run_bit = value;
      src.run_length = 1;
    end
    if (src.run_length > src.longest_run) src.longest_run = src.run_length;
    src.samples++;
    if (src.fill == CM_WINDOW_SAMPLES) begin
      close_fault_run(src);
      $fdisplay(log_fd, "W %0d %0d %0d %0d %0d %h %s", epoch, src.index,
                src.samples / CM_WINDOW_SAMPLES - 1, src.faults, src.longest_run, src.window,
                src.fault_runs.len() > 0 ? src.fault_runs : "-");
      windows_logged++;
      src.fill = 0;
      src.faults = 0;
      src.fault_runs = "";
      src.longest_run = src.run_length;
    end
  endfunction

  task run();
    int quiet;
    vif.src_bit   <= '0;
    vif.src_valid <= '0;
    quiet = quiet_cycles;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (quiet == 0) begin
          epoch++;
          for (int s = 0; s < CM_NSRC; s++) source[s].restart();
        end
        quiet = quiet_cycles;
        vif.src_valid <= '0;
        continue;
      end
      if (quiet > 0) begin
        quiet--;
        vif.src_valid <= '0;
        continue;
      end
      for (int s = 0; s < CM_NSRC; s++) begin
        bit value;
        bit injected;
        if (source[s].valid_pct > 0 && $urandom_range(99) < source[s].valid_pct) begin
          value = source[s].next_sample(injected);
          record(source[s], value, injected);
          vif.src_bit[s]   <= value;
          vif.src_valid[s] <= 1'b1;
        end else begin
          vif.src_bit[s]   <= $urandom_range(1);
          vif.src_valid[s] <= 1'b0;
        end
      end
    end
  endtask

  function void close();
    $fclose(log_fd);
  endfunction
endclass
