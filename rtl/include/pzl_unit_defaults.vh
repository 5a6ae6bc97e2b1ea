// register reset values owned by the datapath units

// ingress
localparam [31:0] PZL_AGC_RESET       = 32'h0004_0400;

// detector
localparam [31:0] PZL_TLOOP_RESET     = 32'h0C80_0A80;
localparam [31:0] PZL_TLOCK_RESET     = 32'h0008_2040;
localparam [31:0] PZL_RHO_MIN_RESET   = 32'h0000_0400;

// carrier loop
localparam [31:0] PZL_CLOOP_RESET     = 32'h0A80_0680;
localparam [31:0] PZL_CACQ_RESET      = 32'h0088_0A80;
localparam [31:0] PZL_CLOCK_RESET     = 32'h0008_4060;

// demapper
localparam [31:0] PZL_LLR_SCALE_RESET = 32'h0000_0100;
localparam [31:0] PZL_EST_RESET       = 32'h0010_0A08;
