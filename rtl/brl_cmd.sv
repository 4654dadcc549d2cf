// Command path. We gather the beats of a command packet into field registers,
// check and normalize the finished packet, and hand it to the route or ACL
// engine queue while an order FIFO records its owner. The head of the order
// FIFO picks the engine whose completion is taken next, which lets the engines
// run in parallel while completions leave in command order. The AXI4-Lite
// registers sit in brl_cmd_regs.
module brl_cmd
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         cmd_tvalid,
    output logic         cmd_tready,
    input  logic [127:0] cmd_tdata,
    input  logic         cmd_tlast,

    output logic        cpl_tvalid,
    input  logic        cpl_tready,
    output logic [63:0] cpl_tdata,
    output logic        cpl_tlast,

    input  logic        axil_awvalid,
    output logic        axil_awready,
    input  logic [11:0] axil_awaddr,
    input  logic        axil_wvalid,
    output logic        axil_wready,
    input  logic [31:0] axil_wdata,
    input  logic [ 3:0] axil_wstrb,
    output logic        axil_bvalid,
    input  logic        axil_bready,
    output logic [ 1:0] axil_bresp,
    input  logic        axil_arvalid,
    output logic        axil_arready,
    input  logic [11:0] axil_araddr,
    output logic        axil_rvalid,
    input  logic        axil_rready,
    output logic [31:0] axil_rdata,
    output logic [ 1:0] axil_rresp,

    output logic       cmd_lpmupd_valid,
    output route_cmd_t cmd_lpmupd_cmd,
    input  logic       lpmupd_cmd_ready,
    input  logic       lpmupd_cmd_done_valid,
    input  status_e    lpmupd_cmd_done_status,
    output logic       cmd_lpmupd_done_ready,

    output logic     cmd_aclupd_valid,
    output acl_cmd_t cmd_aclupd_cmd,
    input  logic     aclupd_cmd_ready,
    input  logic     aclupd_cmd_done_valid,
    input  status_e  aclupd_cmd_done_status,
    output logic     cmd_aclupd_done_ready,

    input logic init_done,
    input logic key_cmd_lookup_strobe,
    input logic key_cmd_walk_strobe,
    input logic arb_cmd_bubble_strobe,
    input logic lpmupd_busy,
    input logic aclupd_busy,
    input logic aclupd_cleanup,
    input logic aclupd_version,

    input lpm_stats_t        lpmupd_cmd_stats,
    input acl_stats_t        aclupd_cmd_stats,
    input alloc_free_words_t alloc_cmd_free_words,
    input alloc_class_t      alloc_cmd_largest_class,

    output logic [ACTION_W-1:0] cmd_default_action
);

  // One waiting command per engine, plus the packet being framed, keeps both
  // engines busy, because each engine takes a command only when idle.
  localparam int ROUTE_QUEUE_DEPTH = 1;
  localparam int ACL_QUEUE_DEPTH = 1;
  localparam int ORDER_DEPTH = 4;
  localparam int CPL_DEPTH = 2;
  localparam int BEAT_W = 3;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int ROUTE_COUNT_W = $clog2(ROUTE_QUEUE_DEPTH + 1);
  localparam int ACL_COUNT_W = $clog2(ACL_QUEUE_DEPTH + 1);

  // A packet that runs past four beats parks its count here until TLAST.
  localparam logic [BEAT_W-1:0] BEAT_COUNT_MAX = 3'd4;

  localparam logic [LEN_W-1:0] V4_MAX_LEN = 8'd32;
  localparam logic [LEN_W-1:0] V6_TRIE_MAX_LEN = 8'd64;
  localparam logic [LEN_W-1:0] V6_MAX_LEN = 8'd128;
  localparam logic [4:0] PORT_MAX_LEN = 5'd16;
  localparam logic [VRF_W:0] VRF_LIMIT = (VRF_W + 1)'(NUM_VRF);
  localparam logic [TUPLE_W:0] TUPLE_LIMIT = (TUPLE_W + 1)'(NUM_TUPLES);

  // Beat layouts
  typedef struct packed {
    logic [25:0]         reserved_top;
    logic [5:0]          dscp;
    logic [7:0]          proto;
    logic [3:0]          reserved_argument;
    logic [19:0]         argument;
    logic [15:0]         prio;
    logic [6:0]          reserved_fam;
    logic                fam;
    logic [VRF_W-1:0]    vrf;
    logic [TUPLE_W-1:0]  tuple;
    logic [TAG_W-1:0]    tag;
    logic [OPCODE_W-1:0] opcode;
  } beat0_t;

  typedef struct packed {
    logic [60:0] reserved_top;
    logic        dscp_exact;
    logic        proto_exact;
    logic        vrf_exact;
    logic [2:0]  reserved_dport;
    logic [4:0]  dport_len;
    logic [2:0]  reserved_sport;
    logic [4:0]  sport_len;
    logic [7:0]  dst_len;
    logic [7:0]  src_len;
    logic [15:0] dport;
    logic [15:0] sport;
  } beat3_t;

  // Packet fields kept until dispatch
  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic [TAG_W-1:0]    tag;
    logic [TUPLE_W-1:0]  tuple;
    logic [VRF_W-1:0]    vrf;
    logic                fam;
    logic [15:0]         prio;
    logic [19:0]         argument;
    logic [7:0]          proto;
    logic [5:0]          dscp;
  } head_t;

  typedef struct packed {
    logic [15:0] sport;
    logic [15:0] dport;
    logic [7:0]  src_len;
    logic [7:0]  dst_len;
    logic [4:0]  sport_len;
    logic [4:0]  dport_len;
    logic        vrf_exact;
    logic        proto_exact;
    logic        dscp_exact;
  } tail_t;

  typedef enum logic [1:0] {
    OWNER_INVALID = 2'd0,
    OWNER_ROUTE   = 2'd1,
    OWNER_ACL     = 2'd2
  } owner_e;

  typedef struct packed {
    owner_e              owner;
    logic [OPCODE_W-1:0] opcode;
    logic [TAG_W-1:0]    tag;
  } order_entry_t;

  typedef struct packed {
    status_e             status;
    logic [OPCODE_W-1:0] opcode;
    logic [TAG_W-1:0]    tag;
  } cpl_entry_t;

  function automatic logic [BEAT_W-1:0] beats_for(input logic [OPCODE_W-1:0] opcode);
    unique case (opcode)
      OP_ROUTE_ADD, OP_ROUTE_DEL: return 3'd2;
      OP_ACL_ADD, OP_ACL_DEL: return 3'd4;
      OP_ACL_COMMIT: return 3'd1;
      default: return 3'd0;
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] normalize(input logic fam, input logic [ADDR_W-1:0] addr);
    return (fam == FAM_V4) ? {addr[31:0], 96'b0} : addr;
  endfunction

  logic                             run_q;

  // Packet framing
  // verilator lint_off UNUSEDSIGNAL
  // Reserved command bits are ignored.
  beat0_t                           beat0;
  beat3_t                           beat3;
  // verilator lint_on UNUSEDSIGNAL
  logic                             beat_accept;
  logic                             first_beat;
  logic         [     OPCODE_W-1:0] packet_opcode;
  logic         [       BEAT_W-1:0] packet_beats;
  logic                             packet_good;
  logic         [       BEAT_W-1:0] beat_count_q;
  head_t                            head_q;
  logic         [       ADDR_W-1:0] beat1_q;
  logic         [       ADDR_W-1:0] beat2_q;
  tail_t                            tail_q;
  logic                             head_route_q;
  logic                             head_acl_q;
  logic                             packet_valid_q;
  logic                             packet_bad_q;

  // Decode and dispatch
  logic                             packet_route;
  logic                             packet_acl;
  logic                             dispatch;
  logic                             vrf_ok;
  logic                             route_len_ok;
  logic                             tuple_ok;
  logic                             acl_len_ok;
  logic                             route_ok;
  logic                             acl_ok;
  logic         [        LEN_W-1:0] addr_max_len;
  logic         [        LEN_W-1:0] route_len;
  route_cmd_t                       route_cmd;
  acl_cmd_t                         acl_cmd;
  order_entry_t                     order_entry;

  // Engine queues
  logic                             route_push;
  logic                             route_pop;
  logic                             route_empty;
  logic                             route_full;
  logic                             acl_push;
  logic                             acl_pop;
  logic                             acl_empty;
  logic                             acl_full;
  order_entry_t                     order_head;
  logic                             order_empty;
  logic                             order_full;

  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads the queue occupancies.
  logic         [ROUTE_COUNT_W-1:0] route_count;
  logic         [  ACL_COUNT_W-1:0] acl_count;
  logic         [ORDER_COUNT_W-1:0] order_count;
  logic         [  CPL_COUNT_W-1:0] cpl_count;
  // verilator lint_on UNUSEDSIGNAL

  // Completion merge
  logic                             head_invalid;
  logic                             head_route;
  logic                             head_acl;
  logic                             merge;
  cpl_entry_t                       merge_entry;
  cpl_entry_t                       cpl_head;
  logic                             cpl_empty;
  logic                             cpl_full;
  logic                             cpl_leave;

  // Run flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= init_done;
    end
  end

  // Packet framing
  assign beat0 = cmd_tdata;
  assign beat3 = cmd_tdata;
  assign cmd_tready = run_q & (~packet_valid_q | dispatch);
  assign beat_accept = cmd_tvalid & cmd_tready;
  assign first_beat = beat_count_q == '0;
  assign packet_opcode = first_beat ? beat0.opcode : head_q.opcode;
  assign packet_beats = beats_for(packet_opcode);
  assign packet_good = (packet_beats != '0) && (beat_count_q + 1'b1 == packet_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q   <= '0;
      packet_valid_q <= 1'b0;
      packet_bad_q   <= 1'b0;
      head_route_q   <= 1'b0;
      head_acl_q     <= 1'b0;
    end else begin
      if (beat_accept) begin
        if (cmd_tlast) begin
          beat_count_q <= '0;
        end else if (beat_count_q != BEAT_COUNT_MAX) begin
          beat_count_q <= beat_count_q + 1'b1;
        end
      end

      if (beat_accept && cmd_tlast) begin
        packet_valid_q <= 1'b1;
        packet_bad_q   <= ~packet_good;
      end else if (dispatch) begin
        packet_valid_q <= 1'b0;
      end

      if (beat_accept && first_beat) begin
        head_route_q <= (beat0.opcode == OP_ROUTE_ADD) || (beat0.opcode == OP_ROUTE_DEL);
        head_acl_q   <= (beat0.opcode == OP_ACL_ADD) || (beat0.opcode == OP_ACL_DEL)
            || (beat0.opcode == OP_ACL_COMMIT);
      end
    end
  end

  // Field capture
  always_ff @(posedge clk) begin
    if (beat_accept && first_beat) begin
      head_q.opcode   <= beat0.opcode;
      head_q.tag      <= beat0.tag;
      head_q.tuple    <= beat0.tuple;
      head_q.vrf      <= beat0.vrf;
      head_q.fam      <= beat0.fam;
      head_q.prio     <= beat0.prio;
      head_q.argument <= beat0.argument;
      head_q.proto    <= beat0.proto;
      head_q.dscp     <= beat0.dscp;
    end

    if (beat_accept && beat_count_q == 3'd1) begin
      beat1_q <= cmd_tdata;
    end

    if (beat_accept && beat_count_q == 3'd2) begin
      beat2_q <= cmd_tdata;
    end

    if (beat_accept && beat_count_q == 3'd3) begin
      tail_q.sport       <= beat3.sport;
      tail_q.dport       <= beat3.dport;
      tail_q.src_len     <= beat3.src_len;
      tail_q.dst_len     <= beat3.dst_len;
      tail_q.sport_len   <= beat3.sport_len;
      tail_q.dport_len   <= beat3.dport_len;
      tail_q.vrf_exact   <= beat3.vrf_exact;
      tail_q.proto_exact <= beat3.proto_exact;
      tail_q.dscp_exact  <= beat3.dscp_exact;
    end
  end

  // Argument checks
  assign vrf_ok = {1'b0, head_q.vrf} < VRF_LIMIT;
  assign tuple_ok = {1'b0, head_q.tuple} < TUPLE_LIMIT;
  assign addr_max_len = (head_q.fam == FAM_V4) ? V4_MAX_LEN : V6_MAX_LEN;

  // Route commands carry their length in the low byte of the priority field.
  assign route_len = head_q.prio[LEN_W-1:0];

  always_comb begin
    if (head_q.fam == FAM_V4) begin
      route_len_ok = route_len <= V4_MAX_LEN;
    end else begin
      route_len_ok = (route_len <= V6_TRIE_MAX_LEN) || (route_len == V6_MAX_LEN);
    end
  end

  assign acl_len_ok = (tail_q.src_len <= addr_max_len) && (tail_q.dst_len <= addr_max_len)
      && (tail_q.sport_len <= PORT_MAX_LEN) && (tail_q.dport_len <= PORT_MAX_LEN);

  assign packet_route = head_route_q & ~packet_bad_q;
  assign packet_acl = head_acl_q & ~packet_bad_q;
  assign route_ok = packet_route & vrf_ok & route_len_ok;
  assign acl_ok = packet_acl
      & ((head_q.opcode == OP_ACL_COMMIT) | (vrf_ok & tuple_ok & acl_len_ok));

  // Route command
  always_comb begin
    route_cmd.del = head_q.opcode == OP_ROUTE_DEL;
    route_cmd.vrf = head_q.vrf;
    route_cmd.fam = head_q.fam;
    route_cmd.len = route_len;
    route_cmd.pfx = normalize(head_q.fam, beat1_q) & prefix_mask128(route_len);
    route_cmd.nh  = route_cmd.del ? '0 : head_q.argument;
  end

  // ACL command
  always_comb begin
    acl_cmd = '0;
    unique case (head_q.opcode)
      OP_ACL_ADD: acl_cmd.op = ACL_OP_ADD;
      OP_ACL_DEL: acl_cmd.op = ACL_OP_DEL;
      default: acl_cmd.op = ACL_OP_COMMIT;
    endcase

    if (acl_cmd.op != ACL_OP_COMMIT) begin
      acl_cmd.tuple            = head_q.tuple;
      acl_cmd.key.vrf          = head_q.vrf;
      acl_cmd.key.fam          = head_q.fam;
      acl_cmd.key.src          = normalize(head_q.fam, beat1_q);
      acl_cmd.key.dst          = normalize(head_q.fam, beat2_q);
      acl_cmd.key.sport        = tail_q.sport;
      acl_cmd.key.dport        = tail_q.dport;
      acl_cmd.key.proto        = head_q.proto;
      acl_cmd.key.dscp         = head_q.dscp;
      acl_cmd.mask.vrf_exact   = tail_q.vrf_exact;
      acl_cmd.mask.src_len     = tail_q.src_len;
      acl_cmd.mask.dst_len     = tail_q.dst_len;
      acl_cmd.mask.sport_len   = tail_q.sport_len;
      acl_cmd.mask.dport_len   = tail_q.dport_len;
      acl_cmd.mask.proto_exact = tail_q.proto_exact;
      acl_cmd.mask.dscp_exact  = tail_q.dscp_exact;
    end

    if (acl_cmd.op == ACL_OP_ADD) begin
      acl_cmd.prio   = head_q.prio;
      acl_cmd.rule   = head_q.argument[RULE_W-1:0];
      acl_cmd.action = head_q.argument[RULE_W+:ACTION_W];
    end
  end

  // Command dispatch
  // Room is judged by the opcode alone to keep the argument checks off the
  // ready path. An invalid route or ACL command may therefore wait for its
  // engine queue.
  assign dispatch   = packet_valid_q & ~order_full & ~(packet_route & route_full)
      & ~(packet_acl & acl_full);
  assign route_push = dispatch & route_ok;
  assign acl_push = dispatch & acl_ok;

  // Owner of the command
  always_comb begin
    order_entry.opcode = head_q.opcode;
    order_entry.tag    = head_q.tag;
    if (route_ok) begin
      order_entry.owner = OWNER_ROUTE;
    end else if (acl_ok) begin
      order_entry.owner = OWNER_ACL;
    end else begin
      order_entry.owner = OWNER_INVALID;
    end
  end

  // Engine queues
  assign route_pop = cmd_lpmupd_valid & lpmupd_cmd_ready;
  assign acl_pop = cmd_aclupd_valid & aclupd_cmd_ready;
  assign cmd_lpmupd_valid = ~route_empty;
  assign cmd_aclupd_valid = ~acl_empty;

  brl_fifo #(
      .WIDTH($bits(route_cmd_t)),
      .DEPTH(ROUTE_QUEUE_DEPTH)
  ) u_route_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (route_push),
      .push_data(route_cmd),
      .pop      (route_pop),
      .pop_data (cmd_lpmupd_cmd),
      .empty    (route_empty),
      .full     (route_full),
      .count    (route_count)
  );

  brl_fifo #(
      .WIDTH($bits(acl_cmd_t)),
      .DEPTH(ACL_QUEUE_DEPTH)
  ) u_acl_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (acl_push),
      .push_data(acl_cmd),
      .pop      (acl_pop),
      .pop_data (cmd_aclupd_cmd),
      .empty    (acl_empty),
      .full     (acl_full),
      .count    (acl_count)
  );

  brl_fifo #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch),
      .push_data(order_entry),
      .pop      (merge),
      .pop_data (order_head),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  // Completion merge
  assign head_invalid = ~order_empty & (order_head.owner == OWNER_INVALID);
  assign head_route = ~order_empty & (order_head.owner == OWNER_ROUTE);
  assign head_acl = ~order_empty & (order_head.owner == OWNER_ACL);
  assign cmd_lpmupd_done_ready = head_route & ~cpl_full;
  assign cmd_aclupd_done_ready = head_acl & ~cpl_full;
  assign merge = ~cpl_full & (head_invalid | (head_route & lpmupd_cmd_done_valid)
      | (head_acl & aclupd_cmd_done_valid));

  always_comb begin
    merge_entry.opcode = order_head.opcode;
    merge_entry.tag    = order_head.tag;
    if (head_route) begin
      merge_entry.status = lpmupd_cmd_done_status;
    end else if (head_acl) begin
      merge_entry.status = aclupd_cmd_done_status;
    end else begin
      merge_entry.status = STATUS_INVALID;
    end
  end

  brl_fifo #(
      .WIDTH($bits(cpl_entry_t)),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (merge),
      .push_data(merge_entry),
      .pop      (cpl_leave),
      .pop_data (cpl_head),
      .empty    (cpl_empty),
      .full     (cpl_full),
      .count    (cpl_count)
  );

  // Completion port
  assign cpl_tvalid = ~cpl_empty;
  assign cpl_tdata  = {36'b0, cpl_head};
  assign cpl_tlast  = 1'b1;
  assign cpl_leave  = cpl_tvalid & cpl_tready;

  // Register block
  brl_cmd_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .axil_awvalid           (axil_awvalid),
      .axil_awready           (axil_awready),
      .axil_awaddr            (axil_awaddr),
      .axil_wvalid            (axil_wvalid),
      .axil_wready            (axil_wready),
      .axil_wdata             (axil_wdata),
      .axil_wstrb             (axil_wstrb),
      .axil_bvalid            (axil_bvalid),
      .axil_bready            (axil_bready),
      .axil_bresp             (axil_bresp),
      .axil_arvalid           (axil_arvalid),
      .axil_arready           (axil_arready),
      .axil_araddr            (axil_araddr),
      .axil_rvalid            (axil_rvalid),
      .axil_rready            (axil_rready),
      .axil_rdata             (axil_rdata),
      .axil_rresp             (axil_rresp),
      .malformed              (dispatch & packet_bad_q),
      .cpl_leave              (cpl_leave),
      .cpl_status             (cpl_head.status),
      .cpl_opcode             (cpl_head.opcode),
      .cpl_tag                (cpl_head.tag),
      .key_cmd_lookup_strobe  (key_cmd_lookup_strobe),
      .key_cmd_walk_strobe    (key_cmd_walk_strobe),
      .arb_cmd_bubble_strobe  (arb_cmd_bubble_strobe),
      .run                    (run_q),
      .lpmupd_busy            (lpmupd_busy),
      .aclupd_busy            (aclupd_busy),
      .aclupd_cleanup         (aclupd_cleanup),
      .aclupd_version         (aclupd_version),
      .lpmupd_cmd_stats       (lpmupd_cmd_stats),
      .aclupd_cmd_stats       (aclupd_cmd_stats),
      .alloc_cmd_free_words   (alloc_cmd_free_words),
      .alloc_cmd_largest_class(alloc_cmd_largest_class),
      .cmd_default_action     (cmd_default_action)
  );

endmodule
