// Barite-TM top-level testbench
// The testbench drives rst_n from a task, and the DUT uses it as an asynchronous reset
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
module brl_tm_tb;
  import brl_tm_ref_pkg::*;
  import brl_tm_tb_pkg::*;

  localparam realtime CLOCK_PERIOD = 2.5ns;

  logic clk;
  logic rst_n;
  longint watchdog_limit;

  logic [3:0][255:0] in_tdata;
  logic [3:0][31:0] in_tkeep;
  logic [3:0] in_tlast;
  logic [3:0][24:0] in_tuser;
  logic [3:0] in_tvalid;
  logic [3:0] in_tready;

  logic [3:0][255:0] out_tdata;
  logic [3:0][31:0] out_tkeep;
  logic [3:0] out_tlast;
  logic [3:0][4:0] out_tuser;
  logic [3:0] out_tvalid;
  logic [3:0] out_tready;

  logic [3:0][7:0] xoff;
  logic [3:0][7:0] pause;

  logic [15:0] axil_awaddr;
  logic axil_awvalid;
  logic axil_awready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [15:0] axil_araddr;
  logic axil_arvalid;
  logic axil_arready;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;

  logic irq;

  // Clock, cycle count and watchdog
  // The cycle count moves at the falling edge, so every model sees one value
  // at a rising edge.
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    watchdog_limit = LARGE_BUILD ? 4_000_000 : 3_000_000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
  end

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("watchdog: no end after %0d clocks", watchdog_limit);
      $display("watchdog: %0d packets waiting to be sent, %0d owed to the egress, in_tready %b",
               waiting_to_send(), outstanding(), in_tready);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Outputs during reset
  always @(negedge clk) begin
    if (!rst_n && (in_tready != '0 || out_tvalid != '0 || xoff != '0 || irq))
      fail($sformatf("during reset: in_tready %b out_tvalid %b xoff %h irq %b", in_tready,
                     out_tvalid, xoff, irq));
  end

  // First in_tready after the end of a reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_end_cycle = -1;
      tready_first_cycle = -1;
    end else begin
      if (reset_end_cycle < 0) reset_end_cycle = cycle;
      if (tready_first_cycle < 0 && in_tready != '0) tready_first_cycle = cycle;
    end
  end

  // xoff edges at the ports, counted from the end of the last reset
  logic [3:0][7:0] xoff_before;
  always @(posedge clk) begin
    if (!rst_n) begin
      xoff_before <= '0;
      for (int p = 0; p < PORTS; p++)
      for (int c = 0; c < CLASSES; c++) begin
        xoff_rises[p][c] = 0;
        xoff_falls[p][c] = 0;
      end
    end else begin
      for (int p = 0; p < PORTS; p++)
      for (int c = 0; c < CLASSES; c++) begin
        if (xoff[p][c] && !xoff_before[p][c]) begin
          xoff_rises[p][c]++;
          xoff_rise_cycle[p][c] = cycle;
        end
        if (!xoff[p][c] && xoff_before[p][c]) begin
          xoff_falls[p][c]++;
          xoff_fall_cycle[p][c] = cycle;
        end
        xoff_now[p][c] = xoff[p][c];
      end
      xoff_before <= xoff;
    end
  end

  // Pause drive, with random flips when a test asks for them
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++) begin
      if (pause_flip_per_mille != 0 && pause_flip_classes[p][c] &&
          $urandom_range(999) < pause_flip_per_mille)
        pause_level[p][c] = !pause_level[p][c];
      pause[p][c] <= pause_level[p][c];
    end
  end

  // Asynchronous reset, asserted away from the clock edge
  task automatic reset_pulse(input int clocks = 5);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic reset_assert();
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
  endtask

  task automatic reset_release();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial rst_n = 1'b1;

  brl_tm_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_tdata      (in_tdata),
      .in_tkeep      (in_tkeep),
      .in_tlast      (in_tlast),
      .in_tuser      (in_tuser),
      .in_tvalid     (in_tvalid),
      .in_tready     (in_tready),
      .out_tdata     (out_tdata),
      .out_tkeep     (out_tkeep),
      .out_tlast     (out_tlast),
      .out_tuser     (out_tuser),
      .out_tvalid    (out_tvalid),
      .out_tready    (out_tready),
      .xoff          (xoff),
      .pause         (pause),
      .s_axil_awaddr (axil_awaddr),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_wdata  (axil_wdata),
      .s_axil_wstrb  (axil_wstrb),
      .s_axil_wvalid (axil_wvalid),
      .s_axil_wready (axil_wready),
      .s_axil_bresp  (axil_bresp),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (axil_bready),
      .s_axil_araddr (axil_araddr),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_rdata  (axil_rdata),
      .s_axil_rresp  (axil_rresp),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (axil_rready),
      .irq           (irq)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    brl_tm_tb_ingress #(
        .PORT(p)
    ) u_ingress (
        .clk   (clk),
        .rst_n (rst_n),
        .tdata (in_tdata[p]),
        .tkeep (in_tkeep[p]),
        .tlast (in_tlast[p]),
        .tuser (in_tuser[p]),
        .tvalid(in_tvalid[p]),
        .tready(in_tready[p]),
        .xoff  (xoff[p])
    );

    brl_tm_tb_egress #(
        .PORT(p)
    ) u_egress (
        .clk   (clk),
        .rst_n (rst_n),
        .tdata (out_tdata[p]),
        .tkeep (out_tkeep[p]),
        .tlast (out_tlast[p]),
        .tuser (out_tuser[p]),
        .tvalid(out_tvalid[p]),
        .tready(out_tready[p]),
        .pause (pause[p])
    );
  end

  brl_tm_tb_axil u_axil (
      .clk         (clk),
      .axil_awvalid(axil_awvalid),
      .axil_awready(axil_awready),
      .axil_awaddr (axil_awaddr),
      .axil_wvalid (axil_wvalid),
      .axil_wready (axil_wready),
      .axil_wdata  (axil_wdata),
      .axil_wstrb  (axil_wstrb),
      .axil_bvalid (axil_bvalid),
      .axil_bready (axil_bready),
      .axil_bresp  (axil_bresp),
      .axil_arvalid(axil_arvalid),
      .axil_arready(axil_arready),
      .axil_araddr (axil_araddr),
      .axil_rvalid (axil_rvalid),
      .axil_rready (axil_rready),
      .axil_rdata  (axil_rdata),
      .axil_rresp  (axil_rresp)
  );

  brl_tm_tests u_tests ();

endmodule
