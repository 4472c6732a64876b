// ============================================================================
// el_csr_defs.vh : register block and rule DMA constants
// ============================================================================

`ifndef EL_CSR_DEFS_VH
`define EL_CSR_DEFS_VH

// ============================================================================
// Initialization states
// ============================================================================
localparam [1:0] EL_CSR_INIT_OFF = 2'd0;
localparam [1:0] EL_CSR_INIT_BUSY = 2'd1;
localparam [1:0] EL_CSR_INIT_DONE = 2'd2;

// ============================================================================
// Rule DMA
// ============================================================================
localparam [2:0] EL_CSR_DMA_IDLE = 3'd0;
localparam [2:0] EL_CSR_DMA_HEADER = 3'd1;
localparam [2:0] EL_CSR_DMA_CHECK = 3'd2;
localparam [2:0] EL_CSR_DMA_WAIT = 3'd3;
localparam [2:0] EL_CSR_DMA_BODY = 3'd4;
localparam [2:0] EL_CSR_DMA_FINISH = 3'd5;

// Beats per read burst, read buffer words and the width of word counts
localparam integer EL_CSR_DMA_BURST = 16;
localparam integer EL_CSR_DMA_BUFFER = 32;
localparam integer EL_CSR_DMA_COUNT_W = 16;

`endif
