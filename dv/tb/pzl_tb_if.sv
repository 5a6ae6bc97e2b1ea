interface pzl_tb_if (
  input logic clk
);

  logic        rst_n;

  logic        s_tvalid;
  logic        s_tready;
  logic [23:0] s_tdata;
  logic [4:0]  s_tuser;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic        m_tvalid;
  logic        m_tready;
  logic [63:0] m_tdata;

  logic        irq;

endinterface
