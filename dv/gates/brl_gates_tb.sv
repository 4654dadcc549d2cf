// Gate-level testbench of the synthesized brl_top (Icarus)

`timescale 1ns / 1ps

module brl_gates_tb;

  localparam int MAX_ROUTES = 16;
  localparam int MAX_RULES = 8;
  localparam int MAX_LOOKUPS = 64;
  localparam int CLOCK_LIMIT = 200000;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [3:0] STATUS_OK = 4'd0;
  localparam logic [3:0] STATUS_DUPLICATE = 4'd3;

  logic clk = 1'b0;
  logic rst_n;

  logic cmd_tvalid;
  wire cmd_tready;
  logic [127:0] cmd_tdata;
  logic cmd_tlast;
  wire cpl_tvalid;
  logic cpl_tready;
  wire [63:0] cpl_tdata;
  wire cpl_tlast;

  logic axil_awvalid;
  wire axil_awready;
  logic [11:0] axil_awaddr;
  logic axil_wvalid;
  wire axil_wready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  wire axil_bvalid;
  logic axil_bready;
  wire [1:0] axil_bresp;
  logic axil_arvalid;
  wire axil_arready;
  logic [11:0] axil_araddr;
  wire axil_rvalid;
  logic axil_rready;
  wire [31:0] axil_rdata;
  wire [1:0] axil_rresp;

  logic req_valid;
  wire req_ready;
  logic [11:0] req_vrf;
  logic req_fam;
  logic [127:0] req_dst;
  logic [127:0] req_src;
  logic [15:0] req_sport;
  logic [15:0] req_dport;
  logic [7:0] req_proto;
  logic [5:0] req_dscp;
  logic [15:0] req_tag;

  wire res_valid;
  logic res_ready;
  wire [15:0] res_tag;
  wire res_route_hit;
  wire [19:0] res_nh;
  wire [7:0] res_len;
  wire res_acl_hit;
  wire [15:0] res_rule;
  wire [3:0] res_action;
  wire res_error;

  integer clock_count = 0;
  integer reset_errors = 0;
  integer traffic_errors = 0;
  logic checking_controls = 1'b0;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > CLOCK_LIMIT) begin
      $display("gates: no end after %0d clocks", CLOCK_LIMIT);
      $display("TEST FAILED");
      $finish;
    end
  end

  brl_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_tvalid   (cmd_tvalid),
      .cmd_tready   (cmd_tready),
      .cmd_tdata    (cmd_tdata),
      .cmd_tlast    (cmd_tlast),
      .cpl_tvalid   (cpl_tvalid),
      .cpl_tready   (cpl_tready),
      .cpl_tdata    (cpl_tdata),
      .cpl_tlast    (cpl_tlast),
      .axil_awvalid (axil_awvalid),
      .axil_awready (axil_awready),
      .axil_awaddr  (axil_awaddr),
      .axil_wvalid  (axil_wvalid),
      .axil_wready  (axil_wready),
      .axil_wdata   (axil_wdata),
      .axil_wstrb   (axil_wstrb),
      .axil_bvalid  (axil_bvalid),
      .axil_bready  (axil_bready),
      .axil_bresp   (axil_bresp),
      .axil_arvalid (axil_arvalid),
      .axil_arready (axil_arready),
      .axil_araddr  (axil_araddr),
      .axil_rvalid  (axil_rvalid),
      .axil_rready  (axil_rready),
      .axil_rdata   (axil_rdata),
      .axil_rresp   (axil_rresp),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_vrf      (req_vrf),
      .req_fam      (req_fam),
      .req_dst      (req_dst),
      .req_src      (req_src),
      .req_sport    (req_sport),
      .req_dport    (req_dport),
      .req_proto    (req_proto),
      .req_dscp     (req_dscp),
      .req_tag      (req_tag),
      .res_valid    (res_valid),
      .res_ready    (res_ready),
      .res_tag      (res_tag),
      .res_route_hit(res_route_hit),
      .res_nh       (res_nh),
      .res_len      (res_len),
      .res_acl_hit  (res_acl_hit),
      .res_rule     (res_rule),
      .res_action   (res_action),
      .res_error    (res_error)
  );

  // Control outputs known
  // Data that a valid qualifies is checked only while that valid is high, because
  // the data of an idle port may legally be unknown. An unknown bit makes the XOR
  // reduction unknown. We avoid $isunknown, which Icarus gets wrong on a
  // concatenation.
  always @(negedge clk) begin
    if (checking_controls) begin
      if ((^{cmd_tready, cpl_tvalid, axil_awready, axil_wready, axil_bvalid, axil_arready,
             axil_rvalid, req_ready, res_valid}) === 1'bx) begin
        report_reset_error("a ready or valid output is unknown");
      end else if (cpl_tvalid && (^{cpl_tlast, cpl_tdata}) === 1'bx) begin
        report_reset_error("a completion is unknown");
      end else if (axil_bvalid && (^axil_bresp) === 1'bx) begin
        report_reset_error("the write response is unknown");
      end else if (axil_rvalid && (^{axil_rresp, axil_rdata}) === 1'bx) begin
        report_reset_error("the read response is unknown");
      end else if (!rst_n && (cmd_tready || cpl_tvalid || req_ready || res_valid)) begin
        report_reset_error("a ready or valid is high in reset");
      end
    end
  end

  task automatic report_reset_error(input string what);
    reset_errors = reset_errors + 1;
    if (reset_errors <= 10) begin
      $display("gates: clock %0d, %s: cmd_tready %b cpl_tvalid %b awready %b wready %b",
               clock_count, what, cmd_tready, cpl_tvalid, axil_awready, axil_wready);
      $display("gates:   bvalid %b bresp %b arready %b rvalid %b rresp %b req_ready %b res_valid %b",
               axil_bvalid, axil_bresp, axil_arready, axil_rvalid, axil_rresp, req_ready,
               res_valid);
    end
  endtask

  // Brute-force reference tables
  logic [11:0] route_vrf[MAX_ROUTES];
  logic route_fam[MAX_ROUTES];
  logic [127:0] route_prefix[MAX_ROUTES];
  logic [7:0] route_length[MAX_ROUTES];
  logic [19:0] route_next_hop[MAX_ROUTES];
  integer route_count = 0;

  logic [3:0] rule_tuple[MAX_RULES];
  logic [11:0] rule_vrf[MAX_RULES];
  logic rule_fam[MAX_RULES];
  logic [127:0] rule_src[MAX_RULES];
  logic [127:0] rule_dst[MAX_RULES];
  logic [15:0] rule_sport[MAX_RULES];
  logic [15:0] rule_dport[MAX_RULES];
  logic [7:0] rule_proto[MAX_RULES];
  logic [5:0] rule_dscp[MAX_RULES];
  logic [7:0] rule_src_length[MAX_RULES];
  logic [7:0] rule_dst_length[MAX_RULES];
  logic [4:0] rule_sport_length[MAX_RULES];
  logic [4:0] rule_dport_length[MAX_RULES];
  logic rule_vrf_exact[MAX_RULES];
  logic rule_proto_exact[MAX_RULES];
  logic rule_dscp_exact[MAX_RULES];
  logic [15:0] rule_priority[MAX_RULES];
  logic [15:0] rule_index[MAX_RULES];
  logic [3:0] rule_action[MAX_RULES];
  logic rule_active[MAX_RULES];
  integer rule_count = 0;

  // Leading bits of an address, IPv4 in bits [31:0]
  function automatic logic prefix_match(input logic fam, input logic [127:0] address,
                                        input logic [127:0] prefix, input integer length);
    logic [127:0] mask;
    integer width;
    width = fam ? 128 : 32;
    if (length == 0) return 1'b1;
    mask = ~128'b0 << (width - length);
    if (!fam) mask = mask & 128'hFFFF_FFFF;
    return ((address ^ prefix) & mask) == 0;
  endfunction

  function automatic logic port_match(input logic [15:0] port, input logic [15:0] rule_port,
                                      input integer length);
    logic [15:0] mask;
    mask = (length == 0) ? 16'h0 : ~16'h0 << (16 - length);
    return ((port ^ rule_port) & mask) == 0;
  endfunction

  // Expected lookup results
  logic expect_route_hit[MAX_LOOKUPS];
  logic [19:0] expect_next_hop[MAX_LOOKUPS];
  logic [7:0] expect_length[MAX_LOOKUPS];
  logic expect_acl_hit[MAX_LOOKUPS];
  logic [15:0] expect_rule[MAX_LOOKUPS];
  logic [3:0] expect_action[MAX_LOOKUPS];
  integer lookups_sent = 0;
  integer lookups_checked = 0;

  task automatic expect_lookup(input integer slot, input logic [11:0] vrf, input logic fam,
                               input logic [127:0] dst, input logic [127:0] src,
                               input logic [15:0] sport, input logic [15:0] dport,
                               input logic [7:0] proto, input logic [5:0] dscp);
    integer best;
    expect_route_hit[slot] = 1'b0;
    expect_next_hop[slot] = '0;
    expect_length[slot] = '0;
    for (integer i = 0; i < route_count; i++) begin
      if (route_vrf[i] == vrf && route_fam[i] == fam &&
          prefix_match(fam, dst, route_prefix[i], route_length[i]) &&
          (!expect_route_hit[slot] || route_length[i] > expect_length[slot])) begin
        expect_route_hit[slot] = 1'b1;
        expect_next_hop[slot] = route_next_hop[i];
        expect_length[slot] = route_length[i];
      end
    end

    best = -1;
    for (integer i = 0; i < rule_count; i++) begin
      if (rule_active[i] && rule_fam[i] == fam && (!rule_vrf_exact[i] || rule_vrf[i] == vrf) &&
          prefix_match(fam, src, rule_src[i], rule_src_length[i]) &&
          prefix_match(fam, dst, rule_dst[i], rule_dst_length[i]) &&
          port_match(sport, rule_sport[i], rule_sport_length[i]) &&
          port_match(dport, rule_dport[i], rule_dport_length[i]) &&
          (!rule_proto_exact[i] || rule_proto[i] == proto) &&
          (!rule_dscp_exact[i] || rule_dscp[i] == dscp)) begin
        if (best < 0 || rule_priority[i] > rule_priority[best] ||
            (rule_priority[i] == rule_priority[best] && rule_tuple[i] < rule_tuple[best]))
          best = i;
      end
    end
    expect_acl_hit[slot] = best >= 0;
    expect_rule[slot] = best >= 0 ? rule_index[best] : 16'h0;
    expect_action[slot] = best >= 0 ? rule_action[best] : 4'h0;
  endtask

  // AXI4-Lite read
  task automatic register_read(input logic [11:0] address, output logic [31:0] data);
    @(negedge clk);
    axil_arvalid = 1'b1;
    axil_araddr = address;
    @(posedge clk);
    while (!axil_arready) @(posedge clk);
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_araddr = 'x;
    axil_rready = 1'b1;
    while (!axil_rvalid) @(negedge clk);
    data = axil_rdata;
    if (axil_rresp !== 2'b00) begin
      $display("gates: read of 0x%03h answered %b", address, axil_rresp);
      traffic_errors = traffic_errors + 1;
    end
    @(posedge clk);
    @(negedge clk);
    axil_rready = 1'b0;
  endtask

  // Command stream
  logic [127:0] beats[4];
  integer commands_sent = 0;
  integer commands_done = 0;
  logic [3:0] expect_status[64];
  logic [7:0] expect_opcode[64];

  task automatic send_command(input integer count, input logic [3:0] status);
    expect_status[commands_sent] = status;
    expect_opcode[commands_sent] = beats[0][7:0];
    commands_sent = commands_sent + 1;
    for (integer i = 0; i < count; i++) begin
      @(negedge clk);
      cmd_tvalid = 1'b1;
      cmd_tdata = beats[i];
      cmd_tlast = i == count - 1;
      @(posedge clk);
      while (!cmd_tready) @(posedge clk);
    end
    @(negedge clk);
    cmd_tvalid = 1'b0;
    cmd_tdata = 'x;
    cmd_tlast = 1'bx;
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cpl_tvalid === 1'b1 && cpl_tready) begin
      if (commands_done >= commands_sent) begin
        $display("gates: completion with no command outstanding");
        traffic_errors = traffic_errors + 1;
      end else if (cpl_tdata[15:0] !== 16'(commands_done) ||
                   cpl_tdata[23:16] !== expect_opcode[commands_done] ||
                   cpl_tdata[27:24] !== expect_status[commands_done]) begin
        $display("gates: completion %0d is tag %h opcode %h status %h, expected status %h",
                 commands_done, cpl_tdata[15:0], cpl_tdata[23:16], cpl_tdata[27:24],
                 expect_status[commands_done]);
        traffic_errors = traffic_errors + 1;
      end
      commands_done <= commands_done + 1;
    end
  end

  task automatic wait_commands();
    while (commands_done < commands_sent) @(posedge clk);
  endtask

  task automatic route_add(input logic [11:0] vrf, input logic fam, input logic [127:0] prefix,
                           input logic [7:0] length, input logic [19:0] next_hop);
    logic duplicate;
    duplicate = 1'b0;
    for (integer i = 0; i < route_count; i++)
      if (route_vrf[i] == vrf && route_fam[i] == fam && route_length[i] == length &&
          prefix_match(fam, prefix, route_prefix[i], length))
        duplicate = 1'b1;
    beats[0] = '0;
    beats[0][7:0] = 8'h01;
    beats[0][23:8] = 16'(commands_sent);
    beats[0][39:28] = vrf;
    beats[0][40] = fam;
    beats[0][55:48] = length;
    beats[0][83:64] = next_hop;
    beats[1] = prefix;
    if (!duplicate) begin
      route_vrf[route_count] = vrf;
      route_fam[route_count] = fam;
      route_prefix[route_count] = prefix;
      route_length[route_count] = length;
      route_next_hop[route_count] = next_hop;
      route_count = route_count + 1;
    end
    send_command(2, duplicate ? STATUS_DUPLICATE : STATUS_OK);
  endtask

  task automatic acl_add(input logic [3:0] tuple, input logic [11:0] vrf, input logic [127:0] src,
                         input logic [127:0] dst, input logic [15:0] sport,
                         input logic [15:0] dport, input logic [7:0] proto,
                         input logic [7:0] src_length, input logic [7:0] dst_length,
                         input logic [4:0] dport_length, input logic proto_exact,
                         input logic [15:0] prio, input logic [15:0] index,
                         input logic [3:0] action);
    rule_tuple[rule_count] = tuple;
    rule_vrf[rule_count] = vrf;
    rule_fam[rule_count] = 1'b0;
    rule_src[rule_count] = src;
    rule_dst[rule_count] = dst;
    rule_sport[rule_count] = sport;
    rule_dport[rule_count] = dport;
    rule_proto[rule_count] = proto;
    rule_dscp[rule_count] = '0;
    rule_src_length[rule_count] = src_length;
    rule_dst_length[rule_count] = dst_length;
    rule_sport_length[rule_count] = '0;
    rule_dport_length[rule_count] = dport_length;
    rule_vrf_exact[rule_count] = 1'b1;
    rule_proto_exact[rule_count] = proto_exact;
    rule_dscp_exact[rule_count] = 1'b0;
    rule_priority[rule_count] = prio;
    rule_index[rule_count] = index;
    rule_action[rule_count] = action;
    rule_active[rule_count] = 1'b0;
    rule_count = rule_count + 1;

    beats[0] = '0;
    beats[0][7:0] = 8'h03;
    beats[0][23:8] = 16'(commands_sent);
    beats[0][27:24] = tuple;
    beats[0][39:28] = vrf;
    beats[0][63:48] = prio;
    beats[0][79:64] = index;
    beats[0][83:80] = action;
    beats[0][95:88] = proto;
    beats[1] = src;
    beats[2] = dst;
    beats[3] = '0;
    beats[3][15:0] = sport;
    beats[3][31:16] = dport;
    beats[3][39:32] = src_length;
    beats[3][47:40] = dst_length;
    beats[3][60:56] = dport_length;
    beats[3][64] = 1'b1;
    beats[3][65] = proto_exact;
    send_command(4, STATUS_OK);
  endtask

  task automatic acl_commit();
    beats[0] = '0;
    beats[0][7:0] = 8'h05;
    beats[0][23:8] = 16'(commands_sent);
    for (integer i = 0; i < rule_count; i++) rule_active[i] = 1'b1;
    send_command(1, STATUS_OK);
  endtask

  // Lookups
  task automatic lookup(input logic [11:0] vrf, input logic fam, input logic [127:0] dst,
                        input logic [127:0] src, input logic [15:0] dport,
                        input logic [7:0] proto);
    expect_lookup(lookups_sent % MAX_LOOKUPS, vrf, fam, dst, src, 16'd1024, dport, proto, 6'd0);
    @(negedge clk);
    req_valid = 1'b1;
    req_vrf = vrf;
    req_fam = fam;
    req_dst = dst;
    req_src = src;
    req_sport = 16'd1024;
    req_dport = dport;
    req_proto = proto;
    req_dscp = '0;
    req_tag = 16'(lookups_sent);
    lookups_sent = lookups_sent + 1;
    @(posedge clk);
    while (!req_ready) @(posedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    {req_vrf, req_fam, req_dst, req_src, req_sport, req_dport, req_proto, req_dscp, req_tag} = 'x;
  endtask

  always @(posedge clk) begin
    integer slot;
    if (rst_n === 1'b1 && res_valid === 1'b1 && res_ready) begin
      slot = lookups_checked % MAX_LOOKUPS;
      if (lookups_checked >= lookups_sent || res_tag !== 16'(lookups_checked) ||
          res_route_hit !== expect_route_hit[slot] || res_nh !== expect_next_hop[slot] ||
          res_len !== expect_length[slot] || res_acl_hit !== expect_acl_hit[slot] ||
          res_rule !== expect_rule[slot] || res_action !== expect_action[slot] ||
          res_error !== 1'b0) begin
        $display("gates: result %0d is tag %h route %b/%h/%0d acl %b/%h/%h error %b", lookups_checked,
                 res_tag, res_route_hit, res_nh, res_len, res_acl_hit, res_rule, res_action,
                 res_error);
        $display("gates:   expected route %b/%h/%0d acl %b/%h/%h", expect_route_hit[slot],
                 expect_next_hop[slot], expect_length[slot], expect_acl_hit[slot], expect_rule[slot],
                 expect_action[slot]);
        traffic_errors = traffic_errors + 1;
      end
      lookups_checked <= lookups_checked + 1;
    end
  end

  task automatic wait_lookups();
    while (lookups_checked < lookups_sent) @(posedge clk);
  endtask

  // Lookup set: hits at every route length, misses, other VRFs and the IPv6 host route
  task automatic lookup_set();
    lookup(12, 0, 128'h0A01_0203, 128'hC0A8_0109, 16'd80, 8'd6);
    lookup(12, 0, 128'h0A01_02FF, 128'hC0A8_0209, 16'd80, 8'd6);
    lookup(12, 0, 128'h0A01_0904, 128'hC0A8_0109, 16'd443, 8'd6);
    lookup(12, 0, 128'h0A02_0000, 128'hC0A8_0109, 16'd80, 8'd17);
    lookup(12, 0, 128'hC0A8_0001, 128'h0A00_0001, 16'd53, 8'd17);
    lookup(12, 0, 128'h0A01_0203, 128'h0A00_0001, 16'd81, 8'd6);
    lookup(13, 0, 128'h0A01_0203, 128'hC0A8_0109, 16'd80, 8'd6);
    lookup(13, 0, 128'h0B00_0001, 128'hC0A8_0109, 16'd80, 8'd6);
    lookup(12, 1, 128'h2001_0DB8_0001_0000_0000_0000_0000_0001, 128'h0, 16'd80, 8'd6);
    lookup(12, 1, 128'h2001_0DB8_0001_0000_0000_0000_0000_0002, 128'h0, 16'd80, 8'd6);
    lookup(12, 1, 128'h2001_0DB8_0002_0000_0000_0000_0000_0001, 128'h0, 16'd80, 8'd6);
    lookup(12, 1, 128'h0A01_0203, 128'h0, 16'd80, 8'd6);
    lookup(200, 0, 128'h0A01_0203, 128'hC0A8_0109, 16'd80, 8'd6);
  endtask

  initial begin
    logic [31:0] data;

    rst_n = 1'b1;
    {cmd_tvalid, axil_awvalid, axil_wvalid, axil_arvalid, req_valid} = '0;
    {cpl_tready, axil_bready, axil_rready, res_ready} = '0;
    {cmd_tdata, cmd_tlast, axil_awaddr, axil_wdata, axil_wstrb, axil_araddr} = 'x;
    {req_vrf, req_fam, req_dst, req_src, req_sport, req_dport, req_proto, req_dscp, req_tag} = 'x;

    // Reset from unknown state
    repeat (3) @(posedge clk);
    #0.6 rst_n = 1'b0;
    @(negedge clk);
    checking_controls = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cpl_tready = 1'b1;
    res_ready = 1'b1;

    // Initialization
    data = '0;
    while (data[0] !== 1'b1) begin
      register_read(REG_STATUS, data);
      if (data[0] === 1'bx || data[0] === 1'bz) begin
        $display("gates: STATUS bit 0 is unknown");
        traffic_errors = traffic_errors + 1;
        data[0] = 1'b1;
      end
    end
    $display("gates: initialization done at clock %0d", clock_count);

    // Routes
    route_add(12, 0, 128'h0000_0000, 0, 20'h00001);
    route_add(12, 0, 128'h0A01_0000, 16, 20'h00042);
    route_add(12, 0, 128'h0A01_0200, 24, 20'h00043);
    route_add(12, 0, 128'h0A01_0203, 32, 20'h00044);
    route_add(12, 0, 128'h0A00_0000, 7, 20'h00045);
    route_add(13, 0, 128'h0A01_0000, 16, 20'h00050);
    route_add(12, 1, 128'h2001_0DB8_0001_0000_0000_0000_0000_0000, 48, 20'h00060);
    route_add(12, 1, 128'h2001_0DB8_0001_0000_0000_0000_0000_0001, 128, 20'h00061);
    route_add(12, 0, 128'h0A01_0000, 16, 20'h00099);

    // ACL rules, staged and not yet visible
    acl_add(0, 12, 128'h0, 128'h0A01_0000, 16'd0, 16'd80, 8'd6, 0, 16, 16, 1, 900, 16'h0101, 4'h1);
    acl_add(1, 12, 128'hC0A8_0000, 128'h0, 16'd0, 16'd0, 8'd0, 16, 0, 0, 0, 900, 16'h0202,
            4'h2);
    acl_add(1, 12, 128'h0A00_0000, 128'h0, 16'd0, 16'd0, 8'd0, 16, 0, 0, 0, 500, 16'h0203, 4'h3);
    wait_commands();
    lookup_set();
    wait_lookups();

    acl_commit();
    wait_commands();
    lookup_set();
    wait_lookups();
    repeat (10) @(posedge clk);

    if (commands_done != commands_sent || lookups_checked != lookups_sent) traffic_errors++;
    $display("gates: reset check %s, %0d errors", reset_errors == 0 ? "passed" : "FAILED",
             reset_errors);
    $display("gates: traffic check %s, %0d commands, %0d lookups, %0d errors",
             traffic_errors == 0 ? "passed" : "FAILED", commands_done, lookups_checked,
             traffic_errors);
    if (reset_errors == 0 && traffic_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
