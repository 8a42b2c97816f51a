module cm_noise_src #(
    parameter int SOURCE = 0,
    parameter longint unsigned SEED = 64'h9E37_79B9_7F4A_7C15,
    parameter string LOG = ""  // empty gives noise_src<SOURCE>.log
) (
    input  logic clk,
    input  logic rst_n,
    input  logic restart,   // the sample of this cycle opens a new window count
    output logic src_bit,
    output logic src_valid
);

  // CONTROLS
  int unsigned valid_permille = 1000;
  int unsigned one_permille = 500;
  bit stuck_on = 0;
  bit stuck_value = 0;
  bit forced[$];  // next valid samples, ahead of any other mode
  bit aligned[$];  // starts at the next window position 0

  // RECORD
  longint unsigned samples = 0;  // since the last reset
  int unsigned window_pos = 0;
  int unsigned window_count = 0;  // complete windows logged
  logic [1023:0] window_data;
  logic [1023:0] windows[int unsigned];

  longint unsigned rng;
  int log_fd;
  bit aligned_run = 0;

  function automatic longint unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int unsigned permille();
    return int'(next_random() % 1000);
  endfunction

  task automatic burst(int unsigned length, bit value);
    repeat (length) forced.push_back(value);
  endtask

  task automatic force_window(logic [1023:0] pattern);
    for (int i = 1023; i >= 0; i--) aligned.push_back(pattern[i]);
  endtask

  initial begin
    automatic longint unsigned seed_mix = 0;
    void'($value$plusargs("NOISE_SEED=%d", seed_mix));
    rng = SEED ^ (64'(SOURCE + 1) * 64'hD1B5_4A32_D192_ED03) ^ (seed_mix * 64'h2545_F491_4F6C_DD1D);
    if (rng == 0) rng = 1;
    log_fd = $fopen(LOG == "" ? $sformatf("noise_src%0d.log", SOURCE) : LOG, "w");
    src_bit = 1'b0;
    src_valid = 1'b0;
  end

  final $fclose(log_fd);

  always @(posedge clk) begin
    bit value;
    bit valid;

    // Account for the sample presented in the cycle that just ended
    if (!rst_n) begin
      samples    = 0;
      window_pos = 0;
    end else begin
      if (restart) window_pos = 0;
      if (src_valid) begin
        samples++;
        window_data[1023-window_pos] = src_bit;
        window_pos++;
        if (window_pos == 1024) begin
          windows[window_count] = window_data;
          $fwrite(log_fd, "%0d %0d %0256h\n", SOURCE, window_count, window_data);
          window_count++;
          window_pos = 0;
        end
      end
    end

    // Next sample
    valid = permille() < valid_permille;
    value = 1'b0;
    if (valid) begin
      if (aligned.size() != 0 && (aligned_run || window_pos == 0)) begin
        aligned_run = 1;
        value = aligned.pop_front();
        if (aligned.size() == 0) aligned_run = 0;
      end else if (forced.size() != 0) value = forced.pop_front();
      else if (stuck_on) value = stuck_value;
      else value = permille() < one_permille;
    end
    src_valid <= valid;
    src_bit   <= value;
  end

endmodule
