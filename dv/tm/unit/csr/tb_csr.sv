// Unit testbench for brl_tm_csr, with brl_tm_admit behind its occupancy port
module tb_csr;
  import brl_tm_pkg::*;

  localparam int MAX_CYCLES = 200_000;
  localparam int NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int COUNT_LAG = 50;
  localparam int CLOCK_PERIOD = 10;
  // Bounds of the interface specification, in clocks of the unit, whose reset
  // ends two clocks after the block's
  localparam int WRITE_BOUND = 150;
  localparam int FIRST_POOL_BOUND = 100 - 2;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register addresses
  localparam int ADDR_ID = 'h0000;
  localparam int ADDR_VERSION = 'h0004;
  localparam int ADDR_BUILD = 'h0008;
  localparam int ADDR_STATUS = 'h0010;
  localparam int ADDR_CONTROL = 'h0014;
  localparam int ADDR_MTU = 'h0018;
  localparam int ADDR_XON_OFFSET = 'h001C;
  localparam int ADDR_ERROR = 'h0020;
  localparam int ADDR_IRQ_MASK = 'h0024;
  localparam int ADDR_XOFF = 'h0028;
  localparam int ADDR_CLASS_MODE = 'h0100;
  localparam int ADDR_CLASS_MIN = 'h0104;
  localparam int ADDR_CLASS_RESERVE = 'h0108;
  localparam int ADDR_CLASS_HEADROOM = 'h010C;
  localparam int ADDR_QUANTUM = 'h0200;
  localparam int ADDR_QUEUE_PACKETS = 'h1000;
  localparam int ADDR_QUEUE_BYTES = 'h1080;
  localparam int ADDR_QUEUE_DROPS = 'h1100;
  localparam int ADDR_PAIR_XOFF = 'h1180;
  localparam int ADDR_PAIR_LOSSLESS = 'h1200;
  localparam int ADDR_DROPS = 'h1280;
  localparam int ADDR_QUEUE_OCC = 'h2000;
  localparam int ADDR_PAIR_OCC = 'h2100;
  localparam int ADDR_SHARED_POOL = 'h2280;
  localparam int ADDR_CELLS_USED = 'h2288;

  logic                                             clk;
  logic                                             rst_n;
  logic        [  AXIL_ADDR_W-1:0]                  s_axil_awaddr;
  logic                                             s_axil_awvalid;
  logic                                             s_axil_awready;
  logic        [  AXIL_DATA_W-1:0]                  s_axil_wdata;
  logic        [AXIL_DATA_W/8-1:0]                  s_axil_wstrb;
  logic                                             s_axil_wvalid;
  logic                                             s_axil_wready;
  logic        [              1:0]                  s_axil_bresp;
  logic                                             s_axil_bvalid;
  logic                                             s_axil_bready;
  logic        [  AXIL_ADDR_W-1:0]                  s_axil_araddr;
  logic                                             s_axil_arvalid;
  logic                                             s_axil_arready;
  logic        [  AXIL_DATA_W-1:0]                  s_axil_rdata;
  logic        [              1:0]                  s_axil_rresp;
  logic                                             s_axil_rvalid;
  logic                                             s_axil_rready;
  logic                                             irq;
  cfg_t                                             cfg;
  logic                                             buf_init_done;
  logic        [    NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_in;
  logic        [    NUM_PORTS-1:0][NUM_CLASSES-1:0] adm_xoff;
  logic        [    NUM_PORTS-1:0]                  ing_csr_drop_valid;
  drop_t       [    NUM_PORTS-1:0]                  ing_csr_drop;
  logic                                             que_csr_enq_valid;
  desc_t                                            que_csr_enq_desc;
  logic                                             csr_adm_occ_read;
  logic        [   OCC_ADDR_W-1:0]                  csr_adm_occ_addr;
  logic        [   OCC_DATA_W-1:0]                  adm_csr_occ_data;
  logic                                             csr_adm_peak_clear;
  logic                                             csr_adm_check;
  logic        [      CLASS_W-1:0]                  csr_adm_check_class;
  class_cfg_t                                       csr_adm_check_cfg;
  logic                                             adm_csr_check_done;
  logic                                             adm_csr_check_fits;
  logic        [    NUM_PORTS-1:0]                  ing_adm_req_valid;
  admit_req_t  [    NUM_PORTS-1:0]                  ing_adm_req;
  logic        [    NUM_PORTS-1:0]                  adm_ing_req_ready;
  logic        [    NUM_PORTS-1:0]                  adm_ing_resp_valid;
  admit_resp_t [    NUM_PORTS-1:0]                  adm_ing_resp;
  logic        [    NUM_PORTS-1:0]                  ing_adm_rel_valid;
  release_t    [    NUM_PORTS-1:0]                  ing_adm_rel;
  logic        [    NUM_PORTS-1:0]                  adm_ing_rel_ready;
  logic        [    NUM_PORTS-1:0]                  adm_egr_rel_ready;

  brl_tm_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .irq                (irq),
      .cfg                (cfg),
      .buf_init_done      (buf_init_done),
      .xoff               (xoff_in),
      .ing_csr_drop_valid (ing_csr_drop_valid),
      .ing_csr_drop       (ing_csr_drop),
      .que_csr_enq_valid  (que_csr_enq_valid),
      .que_csr_enq_desc   (que_csr_enq_desc),
      .csr_adm_occ_read   (csr_adm_occ_read),
      .csr_adm_occ_addr   (csr_adm_occ_addr),
      .adm_csr_occ_data   (adm_csr_occ_data),
      .csr_adm_peak_clear (csr_adm_peak_clear),
      .csr_adm_check      (csr_adm_check),
      .csr_adm_check_class(csr_adm_check_class),
      .csr_adm_check_cfg  (csr_adm_check_cfg),
      .adm_csr_check_done (adm_csr_check_done),
      .adm_csr_check_fits (adm_csr_check_fits)
  );

  brl_tm_admit u_admit (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ing_adm_req_valid  (ing_adm_req_valid),
      .ing_adm_req        (ing_adm_req),
      .adm_ing_req_ready  (adm_ing_req_ready),
      .adm_ing_resp_valid (adm_ing_resp_valid),
      .adm_ing_resp       (adm_ing_resp),
      .ing_adm_rel_valid  (ing_adm_rel_valid),
      .ing_adm_rel        (ing_adm_rel),
      .adm_ing_rel_ready  (adm_ing_rel_ready),
      .egr_adm_rel_valid  ('0),
      .egr_adm_rel        ('0),
      .adm_egr_rel_ready  (adm_egr_rel_ready),
      .xoff               (adm_xoff),
      .csr_adm_occ_read   (csr_adm_occ_read),
      .csr_adm_occ_addr   (csr_adm_occ_addr),
      .adm_csr_occ_data   (adm_csr_occ_data),
      .csr_adm_peak_clear (csr_adm_peak_clear),
      .csr_adm_check      (csr_adm_check),
      .csr_adm_check_class(csr_adm_check_class),
      .csr_adm_check_cfg  (csr_adm_check_cfg),
      .adm_csr_check_done (adm_csr_check_done),
      .adm_csr_check_fits (adm_csr_check_fits)
  );

  int unsigned                 seed;
  int                          errors;
  longint                      cycle;

  // Counter model
  longint                      model_packets    [      NUM_QUEUES];
  longint                      model_bytes      [      NUM_QUEUES];
  longint                      model_queue_drops[      NUM_QUEUES];
  longint                      model_lossless   [       NUM_PAIRS];
  longint                      model_xoff       [       NUM_PAIRS];
  longint                      model_reasons    [NUM_DROP_REASONS];
  bit                          events_on;
  int                          drop_gap         [       NUM_PORTS];
  logic        [NUM_PAIRS-1:0] xoff_last;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle++;

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("ERROR: cycle watchdog of %0d clocks", MAX_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  // AXI4-Lite manager
  // Inputs change a little after the clock edge, with blocking assignments,
  // because two nonblocking writes made across task calls in one time step can
  // lose the later one.
  localparam int DRIVE_SKEW = 1;

  task automatic axil_write(input int addr, input logic [31:0] data, output logic [1:0] resp,
                            input logic [3:0] strb = 4'hF);
    bit address_done;
    bit data_done;
    bit address_now;
    bit data_now;
    address_done = 1'b0;
    data_done = 1'b0;
    #(DRIVE_SKEW);
    s_axil_awaddr  = AXIL_ADDR_W'(addr);
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    do begin
      @(posedge clk);
      address_now = s_axil_awvalid && s_axil_awready;
      data_now = s_axil_wvalid && s_axil_wready;
      #(DRIVE_SKEW);
      if (address_now) begin
        address_done   = 1'b1;
        s_axil_awvalid = 1'b0;
      end
      if (data_now) begin
        data_done = 1'b1;
        s_axil_wvalid = 1'b0;
      end
    end while (!(address_done && data_done));
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    #(DRIVE_SKEW);
    s_axil_bready = 1'b0;
  endtask

  // Time of the edge that took the last read address
  longint read_taken_time;

  task automatic axil_read(input int addr, output logic [31:0] data);
    bit address_now;
    #(DRIVE_SKEW);
    s_axil_araddr  = AXIL_ADDR_W'(addr);
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    do begin
      @(posedge clk);
      address_now = s_axil_arready;
    end while (!address_now);
    read_taken_time = $time;
    #(DRIVE_SKEW);
    s_axil_arvalid = 1'b0;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    #(DRIVE_SKEW);
    s_axil_rready = 1'b0;
  endtask

  task automatic expect_read(input int addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    if (data !== expected) begin
      $display("ERROR: %s at 0x%04x reads 0x%08x, expected 0x%08x", what, addr, data, expected);
      errors++;
    end
  endtask

  task automatic expect_write(input int addr, input logic [31:0] data, input logic [1:0] expected,
                              input string what, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, resp, strb);
    if (resp !== expected) begin
      $display("ERROR: %s write of 0x%08x at 0x%04x answers %0d, expected %0d", what, data, addr,
               resp, expected);
      errors++;
    end
  endtask

  // Refusals leave the register and set ERROR[1], which is then cleared
  task automatic expect_refused(input int addr, input logic [31:0] data, input string what);
    logic [31:0] old_value;
    axil_read(addr, old_value);
    expect_write(addr, data, SLVERR, what);
    expect_read(addr, old_value, {what, " kept"});
    expect_read(ADDR_ERROR, 32'h2, {what, " error bit"});
    expect_write(ADDR_ERROR, 32'h2, OKAY, "error clear");
    expect_read(ADDR_ERROR, 32'h0, "error cleared");
  endtask

  // One admission request, answered in two clocks
  task automatic admit_cells(input int port, input int egress, input int class_index,
                             input int cells, output admit_resp_t resp);
    #(DRIVE_SKEW);
    ing_adm_req[port].egress_port = PORT_W'(egress);
    ing_adm_req[port].traffic_class = CLASS_W'(class_index);
    ing_adm_req[port].cells = PKT_CELLS_W'(cells);
    ing_adm_req_valid[port] = 1'b1;
    do @(posedge clk); while (!adm_ing_req_ready[port]);
    #(DRIVE_SKEW);
    ing_adm_req_valid[port] = 1'b0;
    do @(posedge clk); while (!adm_ing_resp_valid[port]);
    resp = adm_ing_resp[port];
  endtask

  task automatic release_cells(input int port, input int egress, input int class_index,
                               input int cells, input pool_e pool);
    #(DRIVE_SKEW);
    ing_adm_rel[port].ingress_port = PORT_W'(port);
    ing_adm_rel[port].egress_port = PORT_W'(egress);
    ing_adm_rel[port].traffic_class = CLASS_W'(class_index);
    ing_adm_rel[port].pool = pool;
    ing_adm_rel[port].cells = PKT_CELLS_W'(cells);
    ing_adm_rel_valid[port] = 1'b1;
    do @(posedge clk); while (!adm_ing_rel_ready[port]);
    #(DRIVE_SKEW);
    ing_adm_rel_valid[port] = 1'b0;
  endtask

  // Write timing
  // A write's latency runs from the edge that takes the later of its address
  // and data to the edge that raises bvalid. After a class apply, the pass
  // that starts at the next entry 0 must be summed, with the thresholds and
  // xoff that follow from it, by the clock after the response. After an xon
  // offset apply every pair must be refreshed by the sweep in time for xoff
  // of that clock.
  longint                 monitor_cycle;
  bit                     aw_seen;
  bit                     w_seen;
  bit                     write_open;
  longint                 take_cycle;
  int                     write_latency;
  int                     write_latency_max;
  cfg_t                   cfg_seen;
  bit                     class_watch;
  bit                     entry_seen;
  longint                 xoff_ready;
  bit                     xon_watch;
  logic   [NUM_PAIRS-1:0] refreshed;
  longint                 refresh_done;
  int                     class_margin_min;
  int                     xon_margin_min;
  int                     class_settles;
  int                     xon_settles;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_seen = 1'b0;
      w_seen = 1'b0;
      write_open = 1'b0;
      class_watch = 1'b0;
      xon_watch = 1'b0;
      cfg_seen = cfg;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_seen = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_seen = 1'b1;
      if (aw_seen && w_seen && !write_open) begin
        write_open = 1'b1;
        take_cycle = monitor_cycle;
      end

      // Applies
      if (cfg.class_cfg != cfg_seen.class_cfg) begin
        class_watch = 1'b1;
        entry_seen  = 1'b0;
        xoff_ready  = -1;
      end
      if (cfg.xon_offset != cfg_seen.xon_offset) begin
        xon_watch = 1'b1;
        refreshed = '0;
        refresh_done = -1;
      end
      cfg_seen = cfg;
      if (class_watch) begin
        if (!entry_seen && u_admit.sweep_valid_q && u_admit.sweep_pair_q == '0) begin
          entry_seen = 1'b1;
        end else if (entry_seen && xoff_ready < 0 && u_admit.sum_valid_q && u_admit.sum_last_q) begin
          // S is registered in the next clock, the thresholds and xoff in the
          // two after
          xoff_ready = monitor_cycle + 3;
        end
      end
      if (xon_watch && u_admit.sweep_valid_q) begin
        refreshed[u_admit.sweep_pair_q] = 1'b1;
        if (&refreshed && refresh_done < 0) refresh_done = monitor_cycle;
      end

      // Response
      if (write_open && s_axil_bvalid) begin
        write_latency = int'(monitor_cycle - 1 - take_cycle);
        if (write_latency > write_latency_max) write_latency_max = write_latency;
        if (write_latency > WRITE_BOUND) begin
          $display("ERROR: write answered %0d clocks after its address and data", write_latency);
          errors++;
        end
        if (class_watch) begin
          automatic int margin = int'(monitor_cycle + 1 - xoff_ready);
          if (xoff_ready < 0 || margin < 0) begin
            $display("ERROR: class write answered before its pass was summed (margin %0d)", margin);
            errors++;
          end else if (margin < class_margin_min) begin
            class_margin_min = margin;
          end
          class_settles++;
          class_watch = 1'b0;
        end
        if (xon_watch) begin
          // A pair refreshed in clock y has its xoff from y + 2
          automatic int margin = int'(monitor_cycle - 1 - refresh_done);
          if (refresh_done < 0 || margin < 0) begin
            $display("ERROR: xon offset write answered before every pair was refreshed");
            errors++;
          end else if (margin < xon_margin_min) begin
            xon_margin_min = margin;
          end
          xon_settles++;
          xon_watch = 1'b0;
        end
        write_open = 1'b0;
        aw_seen = 1'b0;
        w_seen = 1'b0;
      end
      monitor_cycle++;
    end
  end

  // Occupancy reads back to back until stop_reads, each with its address
  // edge counted from the edge at which rst_n rose
  bit     stop_reads;
  longint reset_time;

  task automatic shared_pool_reads(input int first_pool, input int second_pool, input string what);
    logic [31:0] data;
    int          edge_index;
    while (!stop_reads) begin
      axil_read(ADDR_SHARED_POOL, data);
      edge_index = int'((read_taken_time - reset_time) / CLOCK_PERIOD);
      if (!(data == 32'(first_pool) || data == 32'(second_pool) ||
            (edge_index < FIRST_POOL_BOUND && data == 32'd0))) begin
        $display("ERROR: %s: SHARED_POOL taken at edge %0d after reset reads %0d", what,
                 edge_index, data);
        errors++;
      end
    end
  endtask

  // Class and xon offset writes under back-to-back reads, which hold the
  // sweep one clock in four from the first clock in which a read is taken
  task automatic write_under_reads(input int addr, input int value, input logic [1:0] resp,
                                   input int delay, input string what);
    logic [31:0] data;
    stop_reads = 1'b0;
    fork
      begin
        repeat (delay) @(posedge clk);
        expect_write(addr, 32'(value), resp, what);
        stop_reads = 1'b1;
      end
      while (!stop_reads) axil_read(ADDR_QUEUE_OCC + 4 * $urandom_range(0, NUM_QUEUES - 1), data);
    join
  endtask

  // Counter events at random, with the model counting them
  always @(posedge clk) begin
    if (rst_n && events_on) begin
      logic [NUM_PAIRS-1:0] xoff_now;
      // Enqueues, sometimes several to one queue in a row
      if ($urandom_range(0, 2) != 0) begin
        automatic
        int
        queue_index = $urandom_range(
            0, 3
        ) == 0 ? 5 : $urandom_range(
            0, NUM_QUEUES - 1
        );
        automatic int length = $urandom_range(1, MAX_PACKET_BYTES);
        que_csr_enq_valid <= 1'b1;
        que_csr_enq_desc <= '0;
        que_csr_enq_desc.egress_port <= PORT_W'(queue_index / NUM_CLASSES);
        que_csr_enq_desc.traffic_class <= CLASS_W'(queue_index % NUM_CLASSES);
        que_csr_enq_desc.length <= PKT_LEN_W'(length);
        model_packets[queue_index]++;
        model_bytes[queue_index] += length;
      end else begin
        que_csr_enq_valid <= 1'b0;
      end
      // Drops, admission drops at most one in three clocks per port
      for (int port = 0; port < NUM_PORTS; port++) begin
        automatic int reason = $urandom_range(0, NUM_DROP_REASONS - 1);
        automatic int egress = $urandom_range(0, NUM_PORTS - 1);
        automatic int class_index = $urandom_range(0, NUM_CLASSES - 1);
        if (drop_gap[port] > 0) drop_gap[port]--;
        if ((reason == 2 || reason == 3) && drop_gap[port] > 0) reason = 6;
        if ($urandom_range(0, 3) == 0) begin
          ing_csr_drop_valid[port] <= 1'b1;
          ing_csr_drop[port].reason <= drop_reason_e'(reason);
          ing_csr_drop[port].egress_port <= TUSER_DEST_W'(egress);
          ing_csr_drop[port].traffic_class <= TUSER_DEST_W'(class_index);
          ing_csr_drop[port].length <= TUSER_LEN_W'($urandom_range(0, 9300));
          model_reasons[reason]++;
          if (reason == 2) model_queue_drops[egress*NUM_CLASSES+class_index]++;
          if (reason == 3) model_lossless[port*NUM_CLASSES+class_index]++;
          if (reason == 2 || reason == 3) drop_gap[port] = 3;
        end else begin
          ing_csr_drop_valid[port] <= 1'b0;
        end
      end
      // xoff levels, sometimes many pairs rising together
      xoff_now = xoff_last;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if ($urandom_range(0, 5) == 0) xoff_now[pair] = !xoff_now[pair];
      end
      if ($urandom_range(0, 50) == 0) xoff_now = '1;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if (xoff_now[pair] && !xoff_last[pair]) model_xoff[pair]++;
      end
      xoff_in   <= xoff_now;
      xoff_last <= xoff_now;
    end else begin
      que_csr_enq_valid  <= 1'b0;
      ing_csr_drop_valid <= '0;
    end
  end

  task automatic check_counters(input string what);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      expect_read(ADDR_QUEUE_PACKETS + 4 * queue, 32'(model_packets[queue]), {what, " packets"});
      expect_read(ADDR_QUEUE_BYTES + 4 * queue, 32'(model_bytes[queue]), {what, " bytes"});
      expect_read(ADDR_QUEUE_DROPS + 4 * queue, 32'(model_queue_drops[queue]), {what, " queue drops"
                  });
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      expect_read(ADDR_PAIR_XOFF + 4 * pair, 32'(model_xoff[pair]), {what, " xoff edges"});
      expect_read(ADDR_PAIR_LOSSLESS + 4 * pair, 32'(model_lossless[pair]), {what, " lossless drops"
                  });
    end
    for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
      expect_read(ADDR_DROPS + 4 * reason, 32'(model_reasons[reason]), {what, " drop reason"});
    end
  endtask

  task automatic clear_model();
    model_packets = '{default: 0};
    model_bytes = '{default: 0};
    model_queue_drops = '{default: 0};
    model_lossless = '{default: 0};
    model_xoff = '{default: 0};
    model_reasons = '{default: 0};
  endtask

  initial begin
    logic        [31:0] data;
    admit_resp_t        resp;
    int                 boundary;
    int                 held;
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    events_on = 1'b0;
    drop_gap = '{default: 0};
    xoff_last = '0;
    xoff_in = '0;
    clear_model();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_araddr = '0;
    ing_csr_drop_valid = '0;
    ing_csr_drop = '0;
    que_csr_enq_valid = 1'b0;
    que_csr_enq_desc = '0;
    ing_adm_req_valid = '0;
    ing_adm_req = '0;
    ing_adm_rel_valid = '0;
    ing_adm_rel = '0;
    buf_init_done = 1'b0;
    write_latency_max = 0;
    class_margin_min = 1000;
    xon_margin_min = 1000;
    class_settles = 0;
    xon_settles = 0;
    monitor_cycle = 0;

    // SHARED_POOL read back to back from the first clock after reset. The
    // reads hold the first pass of the sweep as much as software can, and
    // every read taken from the bound on reads S.
    $display("step: SHARED_POOL after reset under reads");
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reset_time = $time;
    stop_reads = 1'b0;
    fork
      shared_pool_reads(NUM_CELLS - NUM_QUEUES * 8, NUM_CELLS - NUM_QUEUES * 8, "reads alone");
      begin
        repeat (3 * FIRST_POOL_BOUND) @(posedge clk);
        stop_reads = 1'b1;
      end
    join

    // CLASS_MIN[7] = 16 presented in the first clock after reset, so that it
    // is taken at the first edge that the port allows (the fourth after the
    // block's rst_n rises), with SHARED_POOL read beside it. It must apply,
    // and S is the new one from its response on.
    $display("step: Class write right after reset");
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reset_time = $time;
    stop_reads = 1'b0;
    fork
      begin
        expect_write(ADDR_CLASS_MIN + 16 * 7, 32'd16, OKAY, "CLASS_MIN right after reset");
        $display("class write after reset answered %0d clocks after its address and data",
                 write_latency);
        stop_reads = 1'b1;
      end
      shared_pool_reads(NUM_CELLS - NUM_QUEUES * 8, NUM_CELLS - NUM_QUEUES * 8 - NUM_PORTS * 8,
                        "beside a class write");
    join
    expect_read(ADDR_CLASS_MIN + 16 * 7, 32'd16, "CLASS_MIN after the early write");
    expect_read(ADDR_ERROR, 32'h0, "ERROR after the early write");
    expect_read(ADDR_SHARED_POOL, 32'(NUM_CELLS - NUM_QUEUES * 8 - NUM_PORTS * 8),
                "SHARED_POOL after the early write");

    // The reset values, read from the first clock after a reset
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Reset values, read from the first clock after reset
    expect_read(ADDR_STATUS, 32'h0, "STATUS old_value init");
    expect_read(ADDR_ID, 32'h4252_544D, "ID");
    expect_read(ADDR_VERSION, 32'h0001_0000, "VERSION");
    expect_read(ADDR_BUILD, {
                7'd0, NUM_CELLS > 2048 ? 1'b1 : 1'b0, 8'(MAX_PACKET_CELLS), 16'(NUM_CELLS)},
                "BUILD");
    expect_read(ADDR_CONTROL, 32'h0000_0F0F, "CONTROL");
    expect_read(ADDR_MTU, 32'd9216, "MTU");
    expect_read(ADDR_XON_OFFSET, 32'd16, "XON_OFFSET");
    expect_read(ADDR_ERROR, 32'h0, "ERROR");
    expect_read(ADDR_IRQ_MASK, 32'h0, "IRQ_MASK");
    expect_read(ADDR_XOFF, 32'h0, "XOFF");
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      expect_read(ADDR_CLASS_MODE + 16 * class_index, 32'h660, "CLASS_MODE");
      expect_read(ADDR_CLASS_MIN + 16 * class_index, 32'd8, "CLASS_MIN");
      expect_read(ADDR_CLASS_RESERVE + 16 * class_index, 32'd0, "CLASS_RESERVE");
      expect_read(ADDR_CLASS_HEADROOM + 16 * class_index, 32'd0, "CLASS_HEADROOM");
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      expect_read(ADDR_QUANTUM + 4 * queue, 32'd2048, "QUANTUM");
    end
    check_counters("reset");
    expect_read(ADDR_SHARED_POOL, 32'(NUM_CELLS - NUM_QUEUES * 8), "SHARED_POOL");
    buf_init_done = 1'b1;
    expect_read(ADDR_STATUS, 32'h1, "STATUS after init");

    $display("step: Unlisted and read-only addresses");
    // Unlisted and read-only addresses
    expect_read('h0FF0, 32'h0, "unlisted");
    expect_read('h3000, 32'h0, "unlisted");
    expect_write(ADDR_ID, 32'h1234, SLVERR, "ID");
    expect_write(ADDR_QUEUE_PACKETS, 32'h1234, SLVERR, "counter");
    expect_write('h0FF0, 32'h1234, SLVERR, "unlisted");
    expect_read(ADDR_ERROR, 32'h0, "ERROR after read-only writes");

    $display("step: Byte strobes");
    // Byte strobes
    expect_write(ADDR_QUANTUM + 4 * 9, 32'h0000_ABCD, OKAY, "QUANTUM");
    expect_write(ADDR_QUANTUM + 4 * 9, 32'h0000_12FF, OKAY, "QUANTUM high byte", 4'b0010);
    expect_read(ADDR_QUANTUM + 4 * 9, 32'h0000_12CD, "QUANTUM after a strobed write");
    if (cfg.quantum[1][1] != 16'h12CD) begin
      $display("ERROR: quantum[1][1] is 0x%04x", cfg.quantum[1][1]);
      errors++;
    end
    expect_write(ADDR_QUANTUM + 4 * 9, 32'd2048, OKAY, "QUANTUM");

    $display("step: Field rules and their boundaries");
    // Field rules and their boundaries
    expect_refused(ADDR_MTU, 32'd0, "MTU 0");
    expect_refused(ADDR_MTU, 32'd9217, "MTU 9217");
    expect_write(ADDR_MTU, 32'd9216, OKAY, "MTU 9216");
    expect_write(ADDR_MTU, 32'd1, OKAY, "MTU 1");
    expect_write(ADDR_MTU, 32'd9216, OKAY, "MTU 9216");
    expect_refused(ADDR_CLASS_MODE + 16 * 2, 32'h0000_06A0, "egress alpha 10");
    expect_refused(ADDR_CLASS_MODE + 16 * 2, 32'h0000_0A60, "ingress alpha 10");
    expect_write(ADDR_CLASS_MODE + 16 * 2, 32'h0000_0990, OKAY, "alpha 9 and 9");
    if (cfg.class_cfg[2].egress_alpha != 4'd9 || cfg.class_cfg[2].ingress_alpha != 4'd9) begin
      $display("ERROR: alpha codes not applied");
      errors++;
    end
    expect_write(ADDR_CLASS_MODE + 16 * 2, 32'h0000_0660, OKAY, "alpha 1");
    expect_refused(ADDR_CLASS_HEADROOM + 16 * 4, 32'(NUM_CELLS + 1), "HR above the buffer");
    expect_refused(ADDR_XON_OFFSET, 32'(NUM_CELLS + 1), "X above the buffer");

    $display("step: R floor of 72 + X, exactly");
    // R floor of 72 + X, exactly
    expect_write(ADDR_CLASS_RESERVE + 16 * 3, 32'd87, OKAY, "R of a lossy class");
    expect_refused(ADDR_CLASS_MODE + 16 * 3, 32'h0000_0661, "lossless with R 87");
    expect_write(ADDR_CLASS_RESERVE + 16 * 3, 32'd88, OKAY, "R 88");
    expect_write(ADDR_CLASS_MODE + 16 * 3, 32'h0000_0661, OKAY, "lossless with R 88");
    expect_refused(ADDR_CLASS_RESERVE + 16 * 3, 32'd87, "R 87 of a lossless class");
    expect_refused(ADDR_XON_OFFSET, 32'd17, "X 17 with R 88");
    expect_write(ADDR_XON_OFFSET, 32'd15, OKAY, "X 15");
    expect_write(ADDR_XON_OFFSET, 32'd16, OKAY, "X 16");
    expect_write(ADDR_CLASS_MODE + 16 * 3, 32'h0000_0660, OKAY, "lossy again");

    $display("step: S of the configured values, exactly at zero");
    // S of the configured values, exactly at zero
    boundary = NUM_CELLS / NUM_QUEUES;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      expect_write(ADDR_CLASS_MIN + 16 * class_index, 32'(boundary), OKAY, "MIN at the boundary");
    end
    expect_read(ADDR_SHARED_POOL, 32'd0, "SHARED_POOL at zero");
    expect_refused(ADDR_CLASS_MIN + 16 * 5, 32'(boundary + 1), "MIN past the boundary");
    expect_write(ADDR_CLASS_RESERVE + 16 * 5, 32'd100, OKAY, "R of a lossy class with S at zero");
    expect_write(ADDR_CLASS_RESERVE + 16 * 5, 32'd0, OKAY, "R of a lossy class");
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      expect_write(ADDR_CLASS_MIN + 16 * class_index, 32'd8, OKAY, "MIN back to 8");
    end

    $display("step: S with held cells");
    // S with held cells: MIN of class 0 shrunk while its queue holds cells
    expect_write(ADDR_CLASS_MIN, 32'd64, OKAY, "MIN 64");
    held = 60;
    admit_cells(0, 0, 0, held, resp);
    if (!resp.admit || resp.pool != POOL_MIN) begin
      $display("ERROR: the held packet went to pool %0d", resp.pool);
      errors++;
    end
    expect_read(ADDR_QUEUE_OCC, 32'(held), "QUEUE_OCC of the held packet");
    expect_read(ADDR_CELLS_USED, 32'(held), "CELLS_USED");
    expect_write(ADDR_CLASS_MIN, 32'd0, OKAY, "MIN 0 while cells are held");
    boundary = (NUM_CELLS - held - 6 * NUM_PORTS * 8) / NUM_PORTS;
    expect_read(ADDR_SHARED_POOL, 32'(NUM_CELLS - held - 7 * NUM_PORTS * 8), "SHARED_POOL held");
    expect_refused(ADDR_CLASS_MIN + 16, 32'(boundary + 1), "MIN past the held boundary");
    expect_write(ADDR_CLASS_MIN + 16, 32'(boundary), OKAY, "MIN at the held boundary");
    expect_read(ADDR_SHARED_POOL, 32'(NUM_CELLS - held - 6 * NUM_PORTS * 8 - NUM_PORTS * boundary),
                "SHARED_POOL at the held boundary");
    expect_write(ADDR_CLASS_MIN + 16, 32'd8, OKAY, "MIN back to 8");
    release_cells(0, 0, 0, held, POOL_MIN);
    expect_write(ADDR_CLASS_MIN, 32'd8, OKAY, "MIN back to 8");
    expect_read(ADDR_CELLS_USED, 32'd0, "CELLS_USED after the release");
    expect_read(ADDR_SHARED_POOL, 32'(NUM_CELLS - NUM_QUEUES * 8), "SHARED_POOL after release");

    $display("step: Writes under back-to-back reads");
    // Writes under back-to-back reads, each applied and answered in time. The
    // delays before the writes walk them over a whole pass of the sweep.
    for (int delay = 0; delay < 160; delay++) begin
      automatic int class_index = $urandom_range(0, NUM_CLASSES - 1);
      write_under_reads(ADDR_CLASS_MIN + 16 * class_index, 8 + $urandom_range(1, 20), OKAY, delay,
                        "MIN under reads");
      write_under_reads(ADDR_CLASS_MIN + 16 * class_index, 8, OKAY, delay, "MIN back under reads");
    end
    write_under_reads(ADDR_CLASS_MIN + 16 * 2, NUM_CELLS, SLVERR, 0, "MIN refused under reads");
    expect_write(ADDR_ERROR, 32'h2, OKAY, "error clear");
    for (int delay = 0; delay < 4; delay++) begin
      write_under_reads(ADDR_XON_OFFSET, 10, OKAY, delay, "X under reads");
      write_under_reads(ADDR_XON_OFFSET, 16, OKAY, delay, "X back under reads");
    end
    $display("writes answered at most %0d clocks after address and data", write_latency_max);
    $display("settle margin %0d clocks after a class write (%0d), %0d after an xon offset (%0d)",
             class_margin_min, class_settles, xon_margin_min, xon_settles);
    expect_read(ADDR_SHARED_POOL, 32'(NUM_CELLS - NUM_QUEUES * 8), "SHARED_POOL after the writes");

    $display("step: Interrupt on a refused write");
    // Interrupt on a refused write
    expect_write(ADDR_IRQ_MASK, 32'h2, OKAY, "IRQ_MASK");
    expect_write(ADDR_MTU, 32'd0, SLVERR, "MTU 0");
    repeat (2) @(posedge clk);
    if (!irq) begin
      $display("ERROR: irq low with a masked-in error");
      errors++;
    end
    expect_write(ADDR_ERROR, 32'h2, OKAY, "error clear");
    repeat (2) @(posedge clk);
    if (irq) begin
      $display("ERROR: irq high after the clear");
      errors++;
    end

    $display("step: Counters under random events");
    // Counters under random events, with reads and writes while they run
    events_on = 1'b1;
    repeat (3000) @(posedge clk);
    for (int index = 0; index < 50; index++) begin
      axil_read(ADDR_QUEUE_PACKETS + 4 * $urandom_range(0, NUM_QUEUES - 1), data);
      expect_write(ADDR_QUANTUM + 4 * $urandom_range(0, 31), 32'd4096, OKAY, "QUANTUM");
    end
    repeat (3000) @(posedge clk);
    events_on = 1'b0;
    repeat (COUNT_LAG) @(posedge clk);
    check_counters("random events");
    expect_read(ADDR_ERROR, 32'h1, "lossless drop error");

    $display("step: Counter clear, then counting again");
    // Counter clear, then counting again
    expect_write(ADDR_CONTROL, 32'h0001_0F0F, OKAY, "counter clear");
    expect_read(ADDR_CONTROL, 32'h0000_0F0F, "CONTROL after clear");
    clear_model();
    check_counters("cleared");
    events_on = 1'b1;
    repeat (2000) @(posedge clk);
    events_on = 1'b0;
    repeat (COUNT_LAG) @(posedge clk);
    check_counters("after clear");

    $display("step: Enables");
    // Enables
    expect_write(ADDR_CONTROL, 32'h0000_0305, OKAY, "enables");
    if (cfg.ingress_enable != 4'h5 || cfg.egress_enable != 4'h3) begin
      $display("ERROR: enables not applied");
      errors++;
    end

    // Reset in the middle of counting, with a read presented in the first
    // clock after it
    $display("step: Reset under traffic");
    events_on = 1'b1;
    repeat (500) @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b0;
    events_on = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_SKEW);
    rst_n = 1'b1;
    clear_model();
    xoff_last = '0;
    xoff_in   = '0;
    expect_read(ADDR_ID, 32'h4252_544D, "ID after reset");
    expect_read(ADDR_CONTROL, 32'h0000_0F0F, "CONTROL after reset");
    repeat (COUNT_LAG) @(posedge clk);
    check_counters("after reset");

    // Counting from zero after the reset, on words last written before it
    events_on = 1'b1;
    repeat (2000) @(posedge clk);
    events_on = 1'b0;
    repeat (COUNT_LAG) @(posedge clk);
    check_counters("counted after reset");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
