// DMA ring engine records, after cm_defs.vh.

// RINGS
localparam CM_DMA_RINGS = `CM_DMA_RINGS;  // ring r serves function r + 1
localparam CM_DMA_RING_W = `CM_DMA_RING_W;
localparam CM_DMA_LK_KIND_W = `CM_DMA_LK_KIND_W;  // translation lookup kind

// ADDRESSES
// Ring records hold a 64-bit address above its alignment.
localparam CM_DMA_LINE_LO = `CM_DMA_LINE_LO;  // 64-byte entries
localparam CM_DMA_WB_LO = `CM_DMA_WB_LO;  // 8-byte write-backs
localparam CM_DMA_DW_LO = 2;
localparam CM_DMA_PAGE_SHIFT = 12;
localparam CM_DMA_LINE_W = `CM_DMA_LINE_W;
localparam CM_DMA_WB_ADDR_W = `CM_DMA_WB_ADDR_W;
localparam CM_DMA_DW_ADDR_W = 64 - CM_DMA_DW_LO;

// An entry address and a ring index both hold the page above this bit.
localparam CM_DMA_PAGE_LO = CM_DMA_PAGE_SHIFT - CM_DMA_LINE_LO;
localparam CM_DMA_RING_PAGE_W = CM_RING_IDX_W - CM_DMA_PAGE_LO;

// RING STATUS
localparam CM_DMA_CAUSE_W = `CM_DMA_CAUSE_W;
localparam CM_DMA_STATUS_W = `CM_DMA_STATUS_W;  // RING_STATUS bits 4:0
localparam CM_DMA_AT_W = `CM_DMA_AT_W;

// ENTRIES
localparam CM_DMA_BUFS = `CM_DMA_BUFS;
localparam CM_DMA_ENTRY_W = `CM_DMA_ENTRY_W;
localparam CM_DMA_WORD_IDX_W = 4;

// WRITE-BACK PAYLOAD
localparam CM_DMA_WBP_PROD_LO = 0;  // DW0
localparam CM_DMA_WBP_STATUS_LO = 32;  // DW1

// RING AND FUNCTION NUMBERS
function [CM_FUNC_W-1:0] cm_dma_func_of;
  input [CM_DMA_RING_W-1:0] ring;
  begin
    cm_dma_func_of = {1'b0, ring} + 1'b1;
  end
endfunction

// Function numbers above the rings never reach this, so the top bit is dropped.
/* verilator lint_off UNUSEDSIGNAL */
function [CM_DMA_RING_W-1:0] cm_dma_ring_of;
  input [CM_FUNC_W-1:0] func;
  begin
    cm_dma_ring_of = func[CM_DMA_RING_W-1:0] - 1'b1;
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

function [CM_DMA_RINGS-1:0] cm_dma_ring_bit;
  input [CM_DMA_RING_W-1:0] ring;
  begin
    cm_dma_ring_bit = {{(CM_DMA_RINGS - 1) {1'b0}}, 1'b1} << ring;
  end
endfunction
