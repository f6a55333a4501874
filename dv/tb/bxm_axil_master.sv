// ============================================================================
// bxm_axil_master.sv : AXI4-Lite master bus-functional model
// ============================================================================
module bxm_axil_master #(
    parameter int AW   = 16,
    parameter int DW   = 32,
    parameter int SALT = 0
) (
    input  logic            clk,
    input  logic            rst,
    output logic            m_awvalid,
    input  logic            m_awready,
    output logic [  AW-1:0] m_awaddr,
    output logic            m_wvalid,
    input  logic            m_wready,
    output logic [  DW-1:0] m_wdata,
    output logic [DW/8-1:0] m_wstrb,
    input  logic            m_bvalid,
    output logic            m_bready,
    input  logic [     1:0] m_bresp,
    output logic            m_arvalid,
    input  logic            m_arready,
    output logic [  AW-1:0] m_araddr,
    input  logic            m_rvalid,
    output logic            m_rready,
    input  logic [  DW-1:0] m_rdata,
    input  logic [     1:0] m_rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int            max_delay = 0;
  bit            skew_en = 1'b0;
  longint        timeout = 100000;
  logic   [63:0] rng_state = 64'hD1B5_4A32_D192_ED03;
  int            writes_done = 0;
  longint        cycle = 0;
  longint        write_accept_cycle = -1;
  int            reads_done = 0;

  logic          awvalid_q = 1'b0;
  logic          wvalid_q = 1'b0;
  logic          arvalid_q = 1'b0;
  logic          bready_q = 1'b0;
  logic          rready_q = 1'b0;

  // Outputs stay low in reset even if a task is still running
  assign m_awvalid = awvalid_q && !rst;
  assign m_wvalid  = wvalid_q && !rst;
  assign m_arvalid = arvalid_q && !rst;
  assign m_bready  = bready_q && !rst;
  assign m_rready  = rready_q && !rst;

  initial begin
    m_awaddr = '0;
    m_wdata  = '0;
    m_wstrb  = '0;
    m_araddr = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic set_seed(input int unsigned seed);
    rng_state = {32'hA076_1D64 ^ SALT, seed} ^ 64'hD1B5_4A32_D192_ED03;
    if (rng_state == 64'h0) rng_state = 64'h1;
  endtask

  task automatic set_delays(input int max_cycles, input bit skew);
    max_delay = max_cycles;
    skew_en   = skew;
  endtask

  function automatic int delay();
    if (max_delay <= 0) return 0;
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return int'(32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32) % unsigned'(max_delay + 1));
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ==========================================================================
  // Write
  // ==========================================================================
  task automatic write_resp(input logic [AW-1:0] addr, input logic [DW-1:0] data,
                            input logic [DW/8-1:0] strb, output logic [1:0] resp);
    int     aw_delay = delay();
    int     w_delay = skew_en ? delay() : aw_delay;
    int     b_delay = delay();
    longint waited = 0;
    longint accept = 0;

    fork
      begin
        wait_cycles(aw_delay);
        m_awaddr  <= addr;
        awvalid_q <= 1'b1;
        do @(posedge clk); while (!(m_awvalid && m_awready));
        awvalid_q <= 1'b0;
        if (cycle > accept) accept = cycle;
      end
      begin
        wait_cycles(w_delay);
        m_wdata  <= data;
        m_wstrb  <= strb;
        wvalid_q <= 1'b1;
        do @(posedge clk); while (!(m_wvalid && m_wready));
        wvalid_q <= 1'b0;
        if (cycle > accept) accept = cycle;
      end
    join
    write_accept_cycle = accept;

    wait_cycles(b_delay);
    bready_q <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > timeout) $fatal(1, "axil_master: no write response for %04h", addr);
    end while (!(m_bvalid && m_bready));
    bready_q <= 1'b0;
    resp = m_bresp;
    writes_done++;
  endtask

  task automatic write(input logic [AW-1:0] addr, input logic [DW-1:0] data);
    logic [1:0] resp;
    write_resp(addr, data, '1, resp);
    if (resp != RESP_OKAY)
      $fatal(1, "axil_master: write %04h = %08h answered %0d", addr, data, resp);
  endtask

  // ==========================================================================
  // Read
  // ==========================================================================
  task automatic read_resp(input logic [AW-1:0] addr, output logic [DW-1:0] data,
                           output logic [1:0] resp);
    longint waited = 0;

    wait_cycles(delay());
    m_araddr  <= addr;
    arvalid_q <= 1'b1;
    do @(posedge clk); while (!(m_arvalid && m_arready));
    arvalid_q <= 1'b0;

    wait_cycles(delay());
    rready_q <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > timeout) $fatal(1, "axil_master: no read data for %04h", addr);
    end while (!(m_rvalid && m_rready));
    rready_q <= 1'b0;
    data = m_rdata;
    resp = m_rresp;
    reads_done++;
  endtask

  task automatic read(input logic [AW-1:0] addr, output logic [DW-1:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != RESP_OKAY) $fatal(1, "axil_master: read %04h answered %0d", addr, resp);
  endtask

  // ==========================================================================
  // Write and read behind a held write response
  // ==========================================================================
  // The first write is offered one cycle after the call. Step 0 is the cycle
  // after both its AW and W are accepted, BREADY rises at step HOLD, and the
  // second write's AW and W and the read are each offered at their own step.
  // RREADY stays high. The steps in which AW, W and AR of the second pair
  // are accepted come back with the read data.
  //
  // Each valid and ready takes at most one nonblocking assignment per cycle,
  // because Verilator does not keep the order of two such assignments to one
  // variable in the same time step.
  task automatic held_response(input logic [AW-1:0] first_addr, input logic [DW-1:0] first_data,
                               input logic [AW-1:0] second_addr, input logic [DW-1:0] second_data,
                               input logic [AW-1:0] read_addr, input int hold, input int aw_step,
                               input int w_step, input int ar_step, output int aw_accept,
                               output int w_accept, output int ar_accept,
                               output logic [DW-1:0] data);
    bit     aw_on = 1'b1;
    bit     w_on = 1'b1;
    bit     ar_on = 1'b0;
    bit     b_on = 1'b0;
    bit     first_aw = 1'b0;
    bit     first_w = 1'b0;
    bit     read_done = 1'b0;
    int     responses = 0;
    int     step = 0;
    longint waited = 0;

    aw_accept = -1;
    w_accept  = -1;
    ar_accept = -1;

    // First write
    @(posedge clk);
    m_awaddr  <= first_addr;
    m_wdata   <= first_data;
    m_wstrb   <= '1;
    awvalid_q <= 1'b1;
    wvalid_q  <= 1'b1;
    bready_q  <= 1'b0;
    rready_q  <= 1'b1;
    while (!(first_aw && first_w)) begin
      @(posedge clk);
      if (m_awvalid && m_awready) first_aw = 1'b1;
      if (m_wvalid && m_wready) first_w = 1'b1;
      if (first_aw) aw_on = 1'b0;
      if (first_w) w_on = 1'b0;
      if (++waited > timeout)
        $fatal(1, "axil_master: first write to %04h not accepted", first_addr);
      if (!(first_aw && first_w)) begin
        awvalid_q <= aw_on;
        wvalid_q  <= w_on;
      end
    end

    // Second write, read and the held response
    while (!(read_done && responses == 2 && aw_accept >= 0 && w_accept >= 0)) begin
      if (step == aw_step) begin
        m_awaddr <= second_addr;
        aw_on = 1'b1;
      end
      if (step == w_step) begin
        m_wdata <= second_data;
        m_wstrb <= '1;
        w_on = 1'b1;
      end
      if (step == ar_step) begin
        m_araddr <= read_addr;
        ar_on = 1'b1;
      end
      if (step == hold) b_on = 1'b1;
      awvalid_q <= aw_on;
      wvalid_q  <= w_on;
      arvalid_q <= ar_on;
      bready_q  <= b_on;

      @(posedge clk);
      if (m_awvalid && m_awready) begin
        aw_on = 1'b0;
        aw_accept = step;
      end
      if (m_wvalid && m_wready) begin
        w_on = 1'b0;
        w_accept = step;
      end
      if (m_arvalid && m_arready) begin
        ar_on = 1'b0;
        ar_accept = step;
      end
      if (m_rvalid && m_rready) begin
        if (m_rresp != RESP_OKAY)
          $fatal(1, "axil_master: read %04h answered %0d", read_addr, m_rresp);
        data = m_rdata;
        read_done = 1'b1;
      end
      if (m_bvalid && m_bready) begin
        if (m_bresp != RESP_OKAY)
          $fatal(1, "axil_master: held write %0d answered %0d", responses, m_bresp);
        responses++;
      end
      step++;
      if (++waited > timeout)
        $fatal(
            1,
            "axil_master: held writes to %04h stuck at step %0d, AW %0d, W %0d, AR %0d, %0d responses, read %0s",
            second_addr,
            step,
            aw_accept,
            w_accept,
            ar_accept,
            responses,
            read_done ? "answered" : "open"
        );
    end
    bready_q <= 1'b0;
    rready_q <= 1'b0;
    writes_done += 2;
    reads_done++;
  endtask

endmodule
