// ============================================================================
// bxm_regs_const.v : slot RAM with round-robin constant ports
// ============================================================================
`include "bxm_defs.vh"
`include "bxm_regs_defs.vh"

module bxm_regs_const #(
    parameter AXI_DW  = 512,
    parameter CLIENTS = `BXM_CP_COUNT
) (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              ld_en,
    input  wire                              ld_we,
    input  wire [        `BXM_CP_ADDR_W-1:0] ld_addr,
    input  wire [                AXI_DW-1:0] ld_wdata,
    output reg                               ld_rsp_valid,
    output wire [           `BXM_WORD_W-1:0] ld_rsp_data,
    input  wire [               CLIENTS-1:0] c_req_valid,
    output reg  [               CLIENTS-1:0] c_req_ready,
    input  wire [CLIENTS*`BXM_CP_ADDR_W-1:0] c_req_addr,
    output reg  [               CLIENTS-1:0] c_rsp_valid,
    output wire [   CLIENTS*`BXM_WORD_W-1:0] c_rsp_data
);

  localparam integer WPB = AXI_DW / `BXM_WORD_W;
  localparam integer SEL_W = (WPB <= 2) ? 1 : $clog2(WPB);
  localparam integer DEPTH = `BXM_NSLOTS * `BXM_SLOT_WORDS / WPB;
  localparam integer RAM_AW = $clog2(DEPTH);
  localparam integer CLIENT_W = (CLIENTS <= 2) ? 1 : $clog2(CLIENTS);
  localparam integer LAST_I = CLIENTS - 1;
  localparam [CLIENT_W-1:0] LAST_CLIENT = LAST_I[CLIENT_W-1:0];

  // Round-robin pick, skipped in any cycle the load side claims the RAM
  reg     [CLIENT_W-1:0] last_reg;
  reg     [CLIENT_W-1:0] pick;
  reg                    pick_found;
  reg     [CLIENT_W-1:0] candidate;
  integer                step;

  always @(*) begin
    pick       = last_reg;
    pick_found = 1'b0;
    candidate  = last_reg;
    for (step = 0; step < CLIENTS; step = step + 1) begin
      candidate = (candidate == LAST_CLIENT) ? {CLIENT_W{1'b0}} : candidate + 1'b1;
      if (!pick_found && c_req_valid[candidate]) begin
        pick       = candidate;
        pick_found = 1'b1;
      end
    end
  end

  wire take = pick_found && !ld_en;

  always @(*) begin
    c_req_ready = {CLIENTS{1'b0}};
    c_req_ready[pick] = take;
  end

  wire [`BXM_CP_ADDR_W-1:0] pick_addr = c_req_addr[pick*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W];

  // Access stage
  // Load requests are registered like client requests, so a client granted
  // in the cycle before never meets a load at the RAM.
  reg                       acc_ld_reg;
  reg                       acc_we_reg;
  reg                       acc_c_reg;
  reg  [`BXM_CP_ADDR_W-1:0] acc_addr_reg;
  reg  [      CLIENT_W-1:0] acc_client_reg;
  reg  [        AXI_DW-1:0] acc_wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_reg   <= LAST_CLIENT;
      acc_ld_reg <= 1'b0;
      acc_we_reg <= 1'b0;
      acc_c_reg  <= 1'b0;
    end else begin
      if (take) begin
        last_reg <= pick;
      end
      acc_ld_reg <= ld_en;
      acc_we_reg <= ld_en && ld_we;
      acc_c_reg  <= take;
    end
  end

  always @(posedge clk) begin
    acc_addr_reg   <= ld_en ? ld_addr : pick_addr;
    acc_client_reg <= pick;
    acc_wdata_reg  <= ld_wdata;
  end

  wire [RAM_AW-1:0] ram_addr = acc_addr_reg[`BXM_CP_ADDR_W-1:SEL_W];
  wire [AXI_DW-1:0] ram_rdata;

  bxm_ram_sp #(
      .WIDTH(AXI_DW),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (acc_ld_reg || acc_c_reg),
      .we   (acc_we_reg),
      .addr (ram_addr),
      .wdata(acc_wdata_reg),
      .rdata(ram_rdata)
  );

  // Word select
  reg                   sel_ld_reg;
  reg                   sel_c_reg;
  reg [      SEL_W-1:0] sel_word_reg;
  reg [   CLIENT_W-1:0] sel_client_reg;
  reg [`BXM_WORD_W-1:0] rsp_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      sel_ld_reg   <= 1'b0;
      sel_c_reg    <= 1'b0;
      ld_rsp_valid <= 1'b0;
      c_rsp_valid  <= {CLIENTS{1'b0}};
    end else begin
      sel_ld_reg   <= acc_ld_reg && !acc_we_reg;
      sel_c_reg    <= acc_c_reg;
      ld_rsp_valid <= sel_ld_reg;
      c_rsp_valid  <= {CLIENTS{1'b0}};
      if (sel_c_reg) begin
        c_rsp_valid[sel_client_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    sel_word_reg   <= acc_addr_reg[SEL_W-1:0];
    sel_client_reg <= acc_client_reg;
    rsp_data_reg   <= ram_rdata[sel_word_reg*`BXM_WORD_W+:`BXM_WORD_W];
  end

  assign ld_rsp_data = rsp_data_reg;
  assign c_rsp_data  = {CLIENTS{rsp_data_reg}};

endmodule
