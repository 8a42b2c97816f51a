// Pool SRAM banks with fetch, refill write and sweep access, and SECDED on the way out.
`include "cm_widths.vh"

module cm_pool_sram (
    input wire clk,
    input wire rst_n,

    // FETCH JOBS
    input  wire                  hrt_job_push,
    input  wire                  dma_job_push,
    input  wire                  seed_job_push,
    input  wire [ `CM_JOB_W-1:0] job_data,
    output wire                  hrt_job_full,
    output wire                  dma_job_full,
    output wire                  seed_job_full,
    output reg                   job_done,
    output reg  [`CM_FUNC_W-1:0] job_done_func,

    // REFILL WRITER
    input  wire                    wr_start,
    input  wire [  `CM_FUNC_W-1:0] wr_func,
    input  wire [ `CM_POOL_AW-1:0] wr_base,
    input  wire [`CM_DIGEST_W-1:0] wr_digest,
    output reg                     commit_valid,
    output reg  [  `CM_FUNC_W-1:0] commit_func,

    // SWEEP
    input wire [`CM_POOL_BANKS-1:0] sweep_req,
    input wire [`CM_POOL_BANKS*`CM_BANK_AW-1:0] sweep_addr,
    output wire [`CM_POOL_BANKS-1:0] sweep_gnt,

    // WORD STREAMS
    output reg        pool_hrt_word_valid,
    output reg [31:0] pool_hrt_word_data,
    output reg        pool_hrt_word_bad,
    output reg        pool_dma_word_valid,
    output reg [31:0] pool_dma_word_data,
    output reg        pool_dma_word_bad,
    output reg        seed_word_valid,
    output reg [31:0] seed_word_data,
    output reg        seed_word_bad,

    // ERRORS
    output reg                  ded_valid,
    output reg [`CM_FUNC_W-1:0] ded_func,
    output reg                  sec_valid
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_W = 4;

  // FETCH QUEUES
  wire [ CM_JOB_W-1:0] hrt_head;
  wire [ CM_JOB_W-1:0] dma_head;
  wire                 hrt_empty;
  wire                 dma_empty;
  reg  [CM_TAKE_W-1:0] hrt_index_q;
  reg  [CM_TAKE_W-1:0] dma_index_q;
  wire                 hrt_pop;
  wire                 dma_pop;

  cm_fifo #(
      .WIDTH(CM_JOB_W),
      .DEPTH(4),
      .AW   (2)
  ) u_hrt_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hrt_job_push),
      .push_data(job_data),
      .pop      (hrt_pop),
      .pop_data (hrt_head),
      .full     (hrt_job_full),
      .empty    (hrt_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()               // fullness is enough here
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cm_fifo #(
      .WIDTH(CM_JOB_W),
      .DEPTH(4),
      .AW   (2)
  ) u_dma_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dma_job_push),
      .push_data(job_data),
      .pop      (dma_pop),
      .pop_data (dma_head),
      .full     (dma_job_full),
      .empty    (dma_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()               // fullness is enough here
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // One seed is served at a time, so its job needs no queue
  reg                  seed_job_valid_q;
  reg  [ CM_JOB_W-1:0] seed_job_q;
  reg  [CM_TAKE_W-1:0] seed_index_q;
  wire                 seed_pop;

  assign seed_job_full = seed_job_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_job_valid_q <= 1'b0;
      seed_job_q <= {CM_JOB_W{1'b0}};
    end else if (seed_job_push) begin
      seed_job_valid_q <= 1'b1;
      seed_job_q <= job_data;
    end else if (seed_pop) begin
      seed_job_valid_q <= 1'b0;
    end
  end

  wire [  CM_FUNC_W-1:0] hrt_func = hrt_head[CM_JOB_W-1-:CM_FUNC_W];
  wire [ CM_POOL_AW-1:0] hrt_addr = hrt_head[CM_TAKE_W+:CM_POOL_AW] + {4'd0, hrt_index_q};
  wire                   hrt_last = (hrt_index_q + 1'b1 == hrt_head[CM_TAKE_W-1:0]);
  wire [  CM_FUNC_W-1:0] dma_func = dma_head[CM_JOB_W-1-:CM_FUNC_W];
  wire [ CM_POOL_AW-1:0] dma_addr = dma_head[CM_TAKE_W+:CM_POOL_AW] + {4'd0, dma_index_q};
  wire                   dma_last = (dma_index_q + 1'b1 == dma_head[CM_TAKE_W-1:0]);
  wire [  CM_FUNC_W-1:0] seed_func = seed_job_q[CM_JOB_W-1-:CM_FUNC_W];
  wire [ CM_POOL_AW-1:0] seed_addr = seed_job_q[CM_TAKE_W+:CM_POOL_AW] + {4'd0, seed_index_q};
  wire                   seed_last = (seed_index_q + 1'b1 == seed_job_q[CM_TAKE_W-1:0]);

  // REFILL WRITER
  reg                    write_busy_q;
  reg  [  CM_FUNC_W-1:0] write_func_q;
  reg  [ CM_POOL_AW-1:0] write_base_q;
  reg  [            2:0] write_index_q;
  reg  [CM_DIGEST_W-1:0] write_digest_q;
  wire [  CM_WORD_W-1:0] write_word = write_digest_q[write_index_q*CM_WORD_W+:CM_WORD_W];
  wire [   CM_ECC_W-1:0] write_code;
  wire [   CM_ECC_W-1:0] zero_code;

  cm_secded_enc u_write_enc (
      .data(write_word),
      .code(write_code)
  );

  cm_secded_enc u_zero_enc (
      .data({CM_WORD_W{1'b0}}),
      .code(zero_code)
  );

  // ARBITRATION
  // A sweep refused three times in a row takes its bank in the fourth cycle,
  // and the normal access waits.
  reg  [CM_POOL_BANKS-1:0] starve_force;
  reg  [              1:0] starve_q                                      [0:CM_POOL_BANKS-1];

  wire                     hrt_cand = !hrt_empty;
  wire                     write_cand = write_busy_q;
  wire                     seed_cand = seed_job_valid_q;
  wire                     dma_cand = !dma_empty;

  reg  [              1:0] pick;  // 0 held read, 1 refill, 2 DMA, 3 seed
  reg  [       BANK_W-1:0] pick_bank;
  reg  [    CM_FUNC_W-1:0] pick_func;
  reg  [   CM_POOL_AW-1:0] pick_addr;

  localparam [1:0] PICK_HRT = 2'd0;
  localparam [1:0] PICK_WRITE = 2'd1;
  localparam [1:0] PICK_DMA = 2'd2;
  localparam [1:0] PICK_SEED = 2'd3;

  always @(*) begin
    if (hrt_cand) begin
      pick      = PICK_HRT;
      pick_func = hrt_func;
      pick_addr = hrt_addr;
    end else if (write_cand) begin
      pick      = PICK_WRITE;
      pick_func = write_func_q;
      pick_addr = write_base_q + {6'd0, write_index_q};
    end else if (seed_cand) begin
      pick      = PICK_SEED;
      pick_func = seed_func;
      pick_addr = seed_addr;
    end else begin
      pick      = PICK_DMA;
      pick_func = dma_func;
      pick_addr = dma_addr;
    end
    pick_bank = pick_func[CM_FUNC_W-1:2];
  end

  wire normal_issue = (hrt_cand || write_cand || seed_cand || dma_cand) && !starve_force[pick_bank];
  wire hrt_issue = normal_issue && (pick == PICK_HRT);
  wire write_issue = normal_issue && (pick == PICK_WRITE);
  wire dma_issue = normal_issue && (pick == PICK_DMA);
  wire seed_issue = normal_issue && (pick == PICK_SEED);

  assign hrt_pop  = hrt_issue && hrt_last;
  assign dma_pop  = dma_issue && dma_last;
  assign seed_pop = seed_issue && seed_last;

  // BANKS
  reg  [CM_POOL_BANKS-1:0] bank_ce_q;
  reg  [CM_POOL_BANKS-1:0] bank_we_q;
  reg  [CM_POOL_BANKS-1:0] bank_normal_q;
  reg  [   CM_BANK_AW-1:0] bank_addr_q   [0:CM_POOL_BANKS-1];
  reg  [     CM_ECC_W-1:0] normal_code_q;
  wire [     CM_ECC_W-1:0] bank_rdata    [0:CM_POOL_BANKS-1];

  genvar b;
  generate
    for (b = 0; b < CM_POOL_BANKS; b = b + 1) begin : g_bank
      wire normal_here = normal_issue && (pick_bank == b);

      assign sweep_gnt[b] = sweep_req[b] && !normal_here;

      always @(*) begin
        starve_force[b] = sweep_req[b] && (starve_q[b] == 2'd3);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          starve_q[b]      <= 2'd0;
          bank_ce_q[b]     <= 1'b0;
          bank_we_q[b]     <= 1'b0;
          bank_normal_q[b] <= 1'b0;
          bank_addr_q[b]   <= {CM_BANK_AW{1'b0}};
        end else begin
          if (!sweep_req[b] || sweep_gnt[b]) begin
            starve_q[b] <= 2'd0;
          end else begin
            starve_q[b] <= starve_q[b] + 1'b1;
          end
          bank_ce_q[b] <= normal_here || sweep_req[b];
          bank_we_q[b] <= normal_here ? write_issue : sweep_req[b];
          bank_normal_q[b] <= normal_here;
          bank_addr_q[b]   <= normal_here ? {pick_func[1:0], pick_addr} :
                              sweep_addr[b*CM_BANK_AW+:CM_BANK_AW];
        end
      end

      cm_ram_sp #(
          .DEPTH(CM_BANK_DEPTH),
          .WIDTH(CM_ECC_W),
          .AW   (CM_BANK_AW)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_ce_q[b]),
          .we   (bank_we_q[b]),
          .addr (bank_addr_q[b]),
          .wdata(bank_normal_q[b] ? normal_code_q : zero_code),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // FETCH AND WRITE PROGRESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrt_index_q    <= 5'd0;
      dma_index_q    <= 5'd0;
      seed_index_q   <= 5'd0;
      write_busy_q   <= 1'b0;
      write_func_q   <= {CM_FUNC_W{1'b0}};
      write_base_q   <= {CM_POOL_AW{1'b0}};
      write_index_q  <= 3'd0;
      write_digest_q <= {CM_DIGEST_W{1'b0}};
      normal_code_q  <= {CM_ECC_W{1'b0}};
      commit_valid   <= 1'b0;
      commit_func    <= {CM_FUNC_W{1'b0}};
      job_done       <= 1'b0;
      job_done_func  <= {CM_FUNC_W{1'b0}};
    end else begin
      if (hrt_issue) begin
        hrt_index_q <= hrt_last ? 5'd0 : hrt_index_q + 1'b1;
      end
      if (dma_issue) begin
        dma_index_q <= dma_last ? 5'd0 : dma_index_q + 1'b1;
      end
      if (seed_issue) begin
        seed_index_q <= seed_last ? 5'd0 : seed_index_q + 1'b1;
      end

      if (wr_start) begin
        write_busy_q   <= 1'b1;
        write_func_q   <= wr_func;
        write_base_q   <= wr_base;
        write_index_q  <= 3'd0;
        write_digest_q <= wr_digest;
      end else if (write_issue) begin
        write_index_q <= write_index_q + 1'b1;
        if (write_index_q == 3'd7) begin
          write_busy_q <= 1'b0;
        end
      end

      if (write_issue) begin
        normal_code_q <= write_code;
      end

      // The level rises with the eighth write, so a fetch of these words is
      // issued after the write has reached the bank.
      commit_valid  <= write_issue && (write_index_q == 3'd7);
      commit_func   <= write_func_q;
      job_done      <= hrt_pop || dma_pop || seed_pop;
      job_done_func <= pick_func;
    end
  end

  // READ PIPELINE
  reg                 read_s1;
  reg [          1:0] read_dest_s1;  // pick code of the fetch
  reg [CM_FUNC_W-1:0] read_func_s1;
  reg [   BANK_W-1:0] read_bank_s1;
  reg                 read_s2;
  reg [          1:0] read_dest_s2;
  reg [CM_FUNC_W-1:0] read_func_s2;
  reg [   BANK_W-1:0] read_bank_s2;
  reg                 read_s3;
  reg [          1:0] read_dest_s3;
  reg [CM_FUNC_W-1:0] read_func_s3;
  reg [ CM_ECC_W-1:0] read_code_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1      <= 1'b0;
      read_dest_s1 <= PICK_HRT;
      read_func_s1 <= {CM_FUNC_W{1'b0}};
      read_bank_s1 <= {BANK_W{1'b0}};
      read_s2      <= 1'b0;
      read_dest_s2 <= PICK_HRT;
      read_func_s2 <= {CM_FUNC_W{1'b0}};
      read_bank_s2 <= {BANK_W{1'b0}};
      read_s3      <= 1'b0;
      read_dest_s3 <= PICK_HRT;
      read_func_s3 <= {CM_FUNC_W{1'b0}};
      read_code_s3 <= {CM_ECC_W{1'b0}};
    end else begin
      read_s1      <= hrt_issue || dma_issue || seed_issue;
      read_dest_s1 <= pick;
      read_func_s1 <= pick_func;
      read_bank_s1 <= pick_bank;
      read_s2      <= read_s1;
      read_dest_s2 <= read_dest_s1;
      read_func_s2 <= read_func_s1;
      read_bank_s2 <= read_bank_s1;
      read_s3      <= read_s2;
      if (read_s2) begin
        read_dest_s3 <= read_dest_s2;
        read_func_s3 <= read_func_s2;
        read_code_s3 <= bank_rdata[read_bank_s2];
      end
    end
  end

  // DECODE
  wire [CM_WORD_W-1:0] read_data;
  wire                 read_single;
  wire                 read_double;

  cm_secded_dec u_read_dec (
      .code  (read_code_s3),
      .data  (read_data),
      .single(read_single),
      .double(read_double)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_hrt_word_valid <= 1'b0;
      pool_hrt_word_data  <= {CM_WORD_W{1'b0}};
      pool_hrt_word_bad   <= 1'b0;
      pool_dma_word_valid <= 1'b0;
      pool_dma_word_data  <= {CM_WORD_W{1'b0}};
      pool_dma_word_bad   <= 1'b0;
      seed_word_valid     <= 1'b0;
      seed_word_data      <= {CM_WORD_W{1'b0}};
      seed_word_bad       <= 1'b0;
      ded_valid           <= 1'b0;
      ded_func            <= {CM_FUNC_W{1'b0}};
      sec_valid           <= 1'b0;
    end else begin
      pool_hrt_word_valid <= read_s3 && (read_dest_s3 == PICK_HRT);
      pool_dma_word_valid <= read_s3 && (read_dest_s3 == PICK_DMA);
      seed_word_valid     <= read_s3 && (read_dest_s3 == PICK_SEED);
      pool_hrt_word_data  <= read_double ? {CM_WORD_W{1'b0}} : read_data;
      pool_dma_word_data  <= read_double ? {CM_WORD_W{1'b0}} : read_data;
      seed_word_data      <= read_double ? {CM_WORD_W{1'b0}} : read_data;
      pool_hrt_word_bad   <= read_double;
      pool_dma_word_bad   <= read_double;
      seed_word_bad       <= read_double;
      ded_valid           <= read_s3 && read_double;
      ded_func            <= read_func_s3;
      sec_valid           <= read_s3 && read_single;
    end
  end

endmodule
