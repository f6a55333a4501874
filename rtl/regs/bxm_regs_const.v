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

  // Request queues
  // Requests wait in a two-entry queue per client, so c_req_ready follows
  // the queue count alone and no path runs from c_req_valid to c_req_ready.
  // Two entries let a lone client keep one request per cycle.
  wire [       CLIENTS-1:0] queue_ready;
  wire [       CLIENTS-1:0] queue_valid;
  wire [       CLIENTS-1:0] queue_pop;
  wire [`BXM_CP_ADDR_W-1:0] queue_addr  [0:CLIENTS-1];

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_queue
      /* verilator lint_off PINCONNECTEMPTY */
      bxm_fifo #(
          .WIDTH(`BXM_CP_ADDR_W),
          .DEPTH(2)
      ) u_queue (
          .clk      (clk),
          .rst      (rst),
          .in_valid (c_req_valid[client]),
          .in_ready (queue_ready[client]),
          .in_data  (c_req_addr[client*`BXM_CP_ADDR_W+:`BXM_CP_ADDR_W]),
          .out_valid(queue_valid[client]),
          .out_ready(queue_pop[client]),
          .out_data (queue_addr[client]),
          .count    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  always @(*) begin
    c_req_ready = queue_ready & {CLIENTS{!rst}};
  end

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
      if (!pick_found && queue_valid[candidate]) begin
        pick       = candidate;
        pick_found = 1'b1;
      end
    end
  end

  wire take = pick_found && !ld_en;

  assign queue_pop = {{(CLIENTS - 1) {1'b0}}, take} << pick;

  wire [`BXM_CP_ADDR_W-1:0] pick_addr = queue_addr[pick];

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

  // Slot RAM banks
  // Each bank holds one word position of a load beat. A read enables only
  // the bank of its word, and a load write enables all of them.
  wire [RAM_AW-1:0] ram_addr = acc_addr_reg[`BXM_CP_ADDR_W-1:SEL_W];
  wire [ SEL_W-1:0] acc_word = acc_addr_reg[SEL_W-1:0];
  wire [AXI_DW-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < WPB; bank = bank + 1) begin : g_bank
      localparam [SEL_W-1:0] BANK_INDEX = bank;
      wire bank_en = acc_we_reg || ((acc_ld_reg || acc_c_reg) && (acc_word == BANK_INDEX));

      bxm_ram_sp #(
          .WIDTH(`BXM_WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (acc_we_reg),
          .addr (ram_addr),
          .wdata(acc_wdata_reg[bank*`BXM_WORD_W+:`BXM_WORD_W]),
          .rdata(bank_rdata[bank*`BXM_WORD_W+:`BXM_WORD_W])
      );
    end
  endgenerate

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
    sel_word_reg   <= acc_word;
    sel_client_reg <= acc_client_reg;
    rsp_data_reg   <= bank_rdata[sel_word_reg*`BXM_WORD_W+:`BXM_WORD_W];
  end

  assign ld_rsp_data = rsp_data_reg;
  assign c_rsp_data  = {CLIENTS{rsp_data_reg}};

endmodule
