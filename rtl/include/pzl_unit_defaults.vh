// register reset values owned by the datapath units

// ingress
localparam [31:0] PZL_AGC_RESET       = 32'h0007_02AC;

// detector
localparam [31:0] PZL_TLOOP_RESET     = 32'h8FC3_058F;
localparam [31:0] PZL_TLOCK_RESET     = 32'h000A_807A;
localparam [31:0] PZL_RHO_MIN_RESET   = 32'h0000_0400;

// carrier loop
localparam [31:0] PZL_CLOOP_RESET     = 32'h0DA8_06C4;
localparam [31:0] PZL_CACQ_RESET      = 32'h0089_0A80;
localparam [31:0] PZL_CLOCK_RESET     = 32'h0008_3050;

// demapper
localparam [31:0] PZL_LLR_SCALE_RESET = 32'h0000_0200;
localparam [31:0] PZL_EST_RESET       = 32'h0000_4088;
