// AXI4-Lite register master of the traffic manager testbench
// Clock counters are int
/* verilator lint_off WIDTHEXPAND */
module brl_tm_tb_axil (
    input logic clk,

    output logic        axil_awvalid,
    input  logic        axil_awready,
    output logic [15:0] axil_awaddr,
    output logic        axil_wvalid,
    input  logic        axil_wready,
    output logic [31:0] axil_wdata,
    output logic [ 3:0] axil_wstrb,
    input  logic        axil_bvalid,
    output logic        axil_bready,
    input  logic [ 1:0] axil_bresp,
    output logic        axil_arvalid,
    input  logic        axil_arready,
    output logic [15:0] axil_araddr,
    input  logic        axil_rvalid,
    output logic        axil_rready,
    input  logic [31:0] axil_rdata,
    input  logic [ 1:0] axil_rresp
);


  initial begin
    axil_awvalid = 1'b0;
    axil_awaddr  = '0;
    axil_wvalid  = 1'b0;
    axil_wdata   = '0;
    axil_wstrb   = '0;
    axil_bready  = 1'b0;
    axil_arvalid = 1'b0;
    axil_araddr  = '0;
    axil_rready  = 1'b0;
  end

  int timeout_clocks = 5000;

  // Clocks from the later of a write's address and data transfers to its first bvalid, or -1
  int write_clocks = -1;

  // Handshake skew: a positive data_delay holds wvalid back after awvalid, a negative one holds
  // awvalid back after wvalid, and response_delay holds bready or rready low after the address
  int data_delay = 0;
  int response_delay = 0;

  // Clocks at which the last write's address, data and response and the last read's address
  // were taken
  longint write_address_cycle = -1;
  longint write_data_cycle = -1;
  longint write_response_cycle = -1;
  longint read_address_cycle = -1;

  // Inputs change a little after the clock edge, with blocking assignments. The simulator
  // can drop the later of two nonblocking writes made across task calls in one time step.
  localparam realtime DRIVE_SKEW = 0.1ns;

  task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hF);
    bit address_done;
    bit data_done;
    bit address_now;
    bit data_now;
    int waited;
    longint taken;
    write_clocks = -1;
    #(DRIVE_SKEW);
    axil_awvalid = (data_delay >= 0);
    axil_awaddr = addr;
    axil_wvalid = (data_delay <= 0);
    axil_wdata = data;
    axil_wstrb = strb;
    axil_bready = (response_delay == 0);
    address_done = 1'b0;
    data_done = 1'b0;
    waited = 0;
    resp = 2'b11;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      address_now = axil_awvalid && axil_awready;
      data_now = axil_wvalid && axil_wready;
      #(DRIVE_SKEW);
      if (address_now) begin
        address_done = 1'b1;
        axil_awvalid = 1'b0;
        write_address_cycle = brl_tm_ref_pkg::cycle;
      end
      if (data_now) begin
        data_done = 1'b1;
        axil_wvalid = 1'b0;
        write_data_cycle = brl_tm_ref_pkg::cycle;
      end
      if (waited + 1 == data_delay && !data_done) axil_wvalid = 1'b1;
      if (waited + 1 == -data_delay && !address_done) axil_awvalid = 1'b1;
      if (++waited > timeout_clocks) begin
        brl_tm_ref_pkg::fail($sformatf("AXI4-Lite write 0x%04h: no awready or wready", addr));
        axil_awvalid = 1'b0;
        axil_wvalid  = 1'b0;
        axil_bready  = 1'b0;
        return;
      end
    end
    taken = brl_tm_ref_pkg::cycle;
    if (response_delay != 0) begin
      repeat (response_delay) begin
        @(posedge clk);
        if (axil_bvalid && write_clocks < 0) write_clocks = int'(brl_tm_ref_pkg::cycle - taken);
      end
      #(DRIVE_SKEW);
      axil_bready = 1'b1;
    end
    do begin
      @(posedge clk);
      if (++waited > timeout_clocks) begin
        brl_tm_ref_pkg::fail($sformatf("AXI4-Lite write 0x%04h: no bvalid", addr));
        #(DRIVE_SKEW);
        axil_bready = 1'b0;
        return;
      end
    end while (!axil_bvalid);
    if (write_clocks < 0) write_clocks = int'(brl_tm_ref_pkg::cycle - taken);
    resp = axil_bresp;
    write_response_cycle = brl_tm_ref_pkg::cycle;
    #(DRIVE_SKEW);
    axil_bready = 1'b0;
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int waited;
    waited = 0;
    data   = '0;
    resp   = 2'b11;
    #(DRIVE_SKEW);
    axil_arvalid = 1'b1;
    axil_araddr  = addr;
    do begin
      @(posedge clk);
      if (++waited > timeout_clocks) begin
        brl_tm_ref_pkg::fail($sformatf("AXI4-Lite read 0x%04h: no arready", addr));
        #(DRIVE_SKEW);
        axil_arvalid = 1'b0;
        return;
      end
    end while (!axil_arready);
    read_address_cycle = brl_tm_ref_pkg::cycle;
    #(DRIVE_SKEW);
    axil_arvalid = 1'b0;
    if (response_delay != 0) begin
      repeat (response_delay) @(posedge clk);
      #(DRIVE_SKEW);
    end
    axil_rready = 1'b1;
    do begin
      @(posedge clk);
      if (++waited > timeout_clocks) begin
        brl_tm_ref_pkg::fail($sformatf("AXI4-Lite read 0x%04h: no rvalid", addr));
        #(DRIVE_SKEW);
        axil_rready = 1'b0;
        return;
      end
    end while (!axil_rvalid);
    data = axil_rdata;
    resp = axil_rresp;
    #(DRIVE_SKEW);
    axil_rready = 1'b0;
  endtask

  // Back-to-back reads
  // read_stream holds arvalid and rready high and cycles through stream_addresses until
  // stream_stop is set, so the block takes each read as soon as it can. A positive gap drops
  // arvalid for that many clocks after each address transfer.
  bit stream_stop;
  bit [15:0] stream_addresses[$];
  bit [15:0] stream_taken_address[$];
  longint stream_taken_cycle[$];
  bit [31:0] stream_data[$];
  int stream_bad_responses;

  task automatic read_stream(input int gap = 0);
    int next;
    int gap_left;
    int waited;
    bit address_now;
    bit data_now;
    stream_taken_address.delete();
    stream_taken_cycle.delete();
    stream_data.delete();
    stream_bad_responses = 0;
    next = 0;
    gap_left = 0;
    waited = 0;
    #(DRIVE_SKEW);
    axil_araddr  = stream_addresses[0];
    axil_arvalid = 1'b1;
    axil_rready  = 1'b1;
    forever begin
      @(posedge clk);
      address_now = axil_arvalid && axil_arready;
      data_now = axil_rvalid && axil_rready;
      if (address_now) begin
        stream_taken_address.push_back(axil_araddr);
        stream_taken_cycle.push_back(brl_tm_ref_pkg::cycle);
        read_address_cycle = brl_tm_ref_pkg::cycle;
        waited = 0;
      end
      if (data_now) begin
        stream_data.push_back(axil_rdata);
        if (axil_rresp != 2'b00) stream_bad_responses++;
      end
      #(DRIVE_SKEW);
      if (address_now) begin
        axil_arvalid = 1'b0;
        next = (next + 1) % stream_addresses.size();
        gap_left = gap;
      end
      if (!axil_arvalid && !stream_stop) begin
        if (gap_left > 0) gap_left--;
        else begin
          axil_araddr  = stream_addresses[next];
          axil_arvalid = 1'b1;
        end
      end
      if (stream_stop && !axil_arvalid && stream_data.size() == stream_taken_cycle.size()) break;
      if (++waited > timeout_clocks) begin
        brl_tm_ref_pkg::fail($sformatf("AXI4-Lite read stream: no transfer in %0d clocks",
                                       timeout_clocks));
        axil_arvalid = 1'b0;
        break;
      end
    end
    axil_rready = 1'b0;
  endtask

endmodule
