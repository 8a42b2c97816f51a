// FAULT INJECTION
// The state store memory, at the path the specification's State store
// section gives for the simulation model of the SRAM macro
`define DRBG_STATE_MEM u_dut.u_dstate.g_ram[0].u_ram.g_macro_64x256.u_macro.mem

// The row is written when its last command ends, at most 32 cycles after
// the command's last beat, so the bench waits that long after settling.
// Bits 0 and 1 of a row lie in the code word of V's low half.
task automatic inject_double(int f);
  repeat (40) @(posedge clk);
  `DRBG_STATE_MEM[f][0] = ~`DRBG_STATE_MEM[f][0];
  `DRBG_STATE_MEM[f][1] = ~`DRBG_STATE_MEM[f][1];
  model.inject_double(f);
endtask

task automatic inject_single(int f);
  repeat (40) @(posedge clk);
  `DRBG_STATE_MEM[f][5] = ~`DRBG_STATE_MEM[f][5];
  model.inject_single(f);
endtask

// Flip one bit of the first block out of the AES pipeline after reset, which
// is the self-test's FIPS 197 block
logic [127:0] fault_value;

task automatic aes_fault_once();
  while (vif.rst_n !== 1'b0) @(negedge clk);
  while (vif.rst_n !== 1'b1) @(negedge clk);
  do @(negedge clk); while (u_dut.daes_dseq_valid !== 1'b1);
  fault_value = u_dut.daes_dseq_block ^ 128'h1;
  force u_dut.daes_dseq_block = fault_value;
  @(negedge clk);
  release u_dut.daes_dseq_block;
endtask
