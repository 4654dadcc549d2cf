// Unit testbench for brl_cmd with stand-in route and ACL engines
module tb_cmd;
  import brl_pkg::*;

  localparam int MAX_CYCLES = 400_000;
  localparam int DRAIN_LIMIT = 20_000;
  localparam int RANDOM_COMMANDS = 10000;
  localparam int CMD_BEATS_MAX = 6;

  localparam bit [11:0] ADDR_ID = 12'h000;
  localparam bit [11:0] ADDR_VERSION = 12'h004;
  localparam bit [11:0] ADDR_BUILD0 = 12'h008;
  localparam bit [11:0] ADDR_BUILD1 = 12'h00C;
  localparam bit [11:0] ADDR_STATUS = 12'h010;
  localparam bit [11:0] ADDR_CONTROL = 12'h014;
  localparam bit [11:0] ADDR_LOOKUPS = 12'h020;
  localparam bit [11:0] ADDR_WALKS = 12'h024;
  localparam bit [11:0] ADDR_BUBBLES = 12'h028;
  localparam bit [11:0] ADDR_MALFORMED = 12'h02C;
  localparam bit [11:0] ADDR_CPL_OK = 12'h030;
  localparam bit [11:0] ADDR_ROUTES_V4 = 12'h050;
  localparam bit [11:0] ADDR_ROUTES_V6 = 12'h054;
  localparam bit [11:0] ADDR_HOST_ROUTES = 12'h058;
  localparam bit [11:0] ADDR_ACL_V0 = 12'h05C;
  localparam bit [11:0] ADDR_ACL_V1 = 12'h060;
  localparam bit [11:0] ADDR_LAST_ERROR = 12'h064;
  localparam bit [11:0] ADDR_FREE_WORDS = 12'h100;
  localparam bit [11:0] ADDR_LARGEST_CLASS = 12'h180;
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  typedef enum int {
    KIND_INVALID,
    KIND_ROUTE,
    KIND_ACL
  } kind_e;

  typedef enum int {
    FRAME_GOOD,
    FRAME_SHORT,
    FRAME_LONG
  } frame_e;

  // One command as software writes it
  typedef struct {
    bit [7:0]   opcode;
    bit [15:0]  tag;
    bit [3:0]   tuple;
    bit [11:0]  vrf;
    bit         fam;
    bit [7:0]   len;
    bit [19:0]  nh;
    bit [15:0]  prio;
    bit [15:0]  rule;
    bit [3:0]   action;
    bit [7:0]   proto;
    bit [5:0]   dscp;
    bit [127:0] src;
    bit [127:0] dst;
    bit [15:0]  sport;
    bit [15:0]  dport;
    bit [7:0]   src_len;
    bit [7:0]   dst_len;
    bit [4:0]   sport_len;
    bit [4:0]   dport_len;
    bit         vrf_exact;
    bit         proto_exact;
    bit         dscp_exact;
    bit         noise;
    frame_e     frame;
    int         extra_beats;
  } command_t;

  typedef struct {
    kind_e     kind;
    bit [15:0] tag;
    bit [7:0]  opcode;
  } expect_t;

  logic                             clk;
  logic                             rst_n;

  logic                             cmd_tvalid;
  logic                             cmd_tready;
  logic              [       127:0] cmd_tdata;
  logic                             cmd_tlast;
  logic                             cpl_tvalid;
  logic                             cpl_tready;
  logic              [        63:0] cpl_tdata;
  logic                             cpl_tlast;
  logic                             axil_awvalid;
  logic                             axil_awready;
  logic              [        11:0] axil_awaddr;
  logic                             axil_wvalid;
  logic                             axil_wready;
  logic              [        31:0] axil_wdata;
  logic              [         3:0] axil_wstrb;
  logic                             axil_bvalid;
  logic                             axil_bready;
  logic              [         1:0] axil_bresp;
  logic                             axil_arvalid;
  logic                             axil_arready;
  logic              [        11:0] axil_araddr;
  logic                             axil_rvalid;
  logic                             axil_rready;
  logic              [        31:0] axil_rdata;
  logic              [         1:0] axil_rresp;
  logic                             cmd_lpmupd_valid;
  route_cmd_t                       cmd_lpmupd_cmd;
  logic                             lpmupd_cmd_ready;
  logic                             lpmupd_cmd_done_valid;
  status_e                          lpmupd_cmd_done_status;
  logic                             cmd_lpmupd_done_ready;
  logic                             cmd_aclupd_valid;
  acl_cmd_t                         cmd_aclupd_cmd;
  logic                             aclupd_cmd_ready;
  logic                             aclupd_cmd_done_valid;
  status_e                          aclupd_cmd_done_status;
  logic                             cmd_aclupd_done_ready;
  logic                             init_done;
  logic                             key_cmd_lookup_strobe;
  logic                             key_cmd_walk_strobe;
  logic                             arb_cmd_bubble_strobe;
  logic                             lpmupd_busy;
  logic                             aclupd_busy;
  logic                             aclupd_cleanup;
  logic                             aclupd_version;
  lpm_stats_t                       lpmupd_cmd_stats;
  acl_stats_t                       aclupd_cmd_stats;
  alloc_free_words_t                alloc_cmd_free_words;
  alloc_class_t                     alloc_cmd_largest_class;
  logic              [ACTION_W-1:0] cmd_default_action;

  // Stimulus settings
  int                               gap_percent;
  int                               cpl_ready_percent;
  int                               route_take_percent;
  int                               route_done_percent;
  int                               acl_take_percent;
  int                               acl_done_percent;
  bit                               strobes_on;

  // Scoreboard
  expect_t                          expect_q                [$];
  route_cmd_t                       route_expect_q          [$];
  acl_cmd_t                         acl_expect_q            [$];
  status_e                          route_status_q          [$];
  status_e                          acl_status_q            [$];
  route_cmd_t                       route_engine_q          [$];
  acl_cmd_t                         acl_engine_q            [$];
  int                               cpl_count               [5];
  int                               cpl_total               [5];
  int                               malformed_count;
  int                               lookup_count;
  int                               walk_count;
  int                               bubble_count;
  bit                [        27:0] last_error;
  bit                [        15:0] next_tag;
  int                               errors;
  int                               cycle;
  int                               tready_low_run;
  int                               tready_low_max;
  logic                             init_done_q;

  brl_cmd u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_tvalid             (cmd_tvalid),
      .cmd_tready             (cmd_tready),
      .cmd_tdata              (cmd_tdata),
      .cmd_tlast              (cmd_tlast),
      .cpl_tvalid             (cpl_tvalid),
      .cpl_tready             (cpl_tready),
      .cpl_tdata              (cpl_tdata),
      .cpl_tlast              (cpl_tlast),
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
      .cmd_lpmupd_valid       (cmd_lpmupd_valid),
      .cmd_lpmupd_cmd         (cmd_lpmupd_cmd),
      .lpmupd_cmd_ready       (lpmupd_cmd_ready),
      .lpmupd_cmd_done_valid  (lpmupd_cmd_done_valid),
      .lpmupd_cmd_done_status (lpmupd_cmd_done_status),
      .cmd_lpmupd_done_ready  (cmd_lpmupd_done_ready),
      .cmd_aclupd_valid       (cmd_aclupd_valid),
      .cmd_aclupd_cmd         (cmd_aclupd_cmd),
      .aclupd_cmd_ready       (aclupd_cmd_ready),
      .aclupd_cmd_done_valid  (aclupd_cmd_done_valid),
      .aclupd_cmd_done_status (aclupd_cmd_done_status),
      .cmd_aclupd_done_ready  (cmd_aclupd_done_ready),
      .init_done              (init_done),
      .key_cmd_lookup_strobe  (key_cmd_lookup_strobe),
      .key_cmd_walk_strobe    (key_cmd_walk_strobe),
      .arb_cmd_bubble_strobe  (arb_cmd_bubble_strobe),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Helpers and tests are static methods of a class, because Verilator inlines a module task
  // at every call site and the program then takes many minutes to compile. A class method is
  // compiled once.
  /* verilator lint_off DECLFILENAME */
  class test_program;

    static function automatic void fail(input string message);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    static function automatic bit chance(input int percent);
      return $urandom_range(99) < percent;
    endfunction

    // Engine answers, drawn from the statuses each command kind can return
    static function automatic status_e route_answer(input route_cmd_t c);
      if (c.del) return chance(50) ? STATUS_OK : STATUS_NOT_FOUND;
      unique case ($urandom_range(
          2
      ))
        0: return STATUS_OK;
        1: return STATUS_TABLE_FULL;
        default: return STATUS_DUPLICATE;
      endcase
    endfunction

    static function automatic status_e acl_answer(input acl_cmd_t c);
      if (c.op == ACL_OP_COMMIT) return STATUS_OK;
      if (c.op == ACL_OP_DEL) begin
        unique case ($urandom_range(
            2
        ))
          0: return STATUS_OK;
          1: return STATUS_NOT_FOUND;
          default: return STATUS_INVALID;
        endcase
      end
      unique case ($urandom_range(
          3
      ))
        0: return STATUS_OK;
        1: return STATUS_TABLE_FULL;
        2: return STATUS_DUPLICATE;
        default: return STATUS_INVALID;
      endcase
    endfunction

    static function automatic bit [127:0] random128();
      return {$urandom(), $urandom(), $urandom(), $urandom()};
    endfunction

    // Reference normalization
    static function automatic bit [127:0] ref_address(input bit fam, input bit [127:0] addr);
      bit [127:0] moved;
      if (fam == FAM_V6) return addr;
      moved = '0;
      for (int i = 0; i < 32; i++) moved[96+i] = addr[i];
      return moved;
    endfunction

    static function automatic bit [127:0] ref_prefix(input bit [127:0] addr, input int len);
      bit [127:0] kept;
      kept = '0;
      for (int i = 0; i < 128 && i < len; i++) kept[127-i] = addr[127-i];
      return kept;
    endfunction

    static function automatic int beats_needed(input bit [7:0] opcode);
      case (opcode)
        OP_ROUTE_ADD, OP_ROUTE_DEL: return 2;
        OP_ACL_ADD, OP_ACL_DEL: return 4;
        OP_ACL_COMMIT: return 1;
        default: return 0;
      endcase
    endfunction

    static function automatic bit is_route(input bit [7:0] opcode);
      return opcode == OP_ROUTE_ADD || opcode == OP_ROUTE_DEL;
    endfunction

    static function automatic bit is_acl_stage(input bit [7:0] opcode);
      return opcode == OP_ACL_ADD || opcode == OP_ACL_DEL;
    endfunction

    // Reference argument checks
    static function automatic bit ref_args_ok(input command_t c);
      int addr_max;
      if (is_route(c.opcode)) begin
        if (int'(c.vrf) >= NUM_VRF) return 1'b0;
        if (c.fam == FAM_V4) return c.len <= 32;
        return c.len <= 64 || c.len == 128;
      end
      if (is_acl_stage(c.opcode)) begin
        addr_max = (c.fam == FAM_V4) ? 32 : 128;
        if (int'(c.vrf) >= NUM_VRF || int'(c.tuple) >= NUM_TUPLES) return 1'b0;
        if (int'(c.src_len) > addr_max || int'(c.dst_len) > addr_max) return 1'b0;
        return c.sport_len <= 16 && c.dport_len <= 16;
      end
      return c.opcode == OP_ACL_COMMIT;
    endfunction

    static function automatic bit frame_ok(input command_t c);
      return beats_needed(c.opcode) != 0 && c.frame == FRAME_GOOD;
    endfunction

    static function automatic route_cmd_t ref_route(input command_t c);
      route_cmd_t r;
      r.del = c.opcode == OP_ROUTE_DEL;
      r.vrf = c.vrf;
      r.fam = c.fam;
      r.len = c.len;
      r.pfx = ref_prefix(ref_address(c.fam, c.src), int'(c.len));
      r.nh  = r.del ? '0 : c.nh;
      return r;
    endfunction

    static function automatic acl_cmd_t ref_acl(input command_t c);
      acl_cmd_t a;
      a = '0;
      if (c.opcode == OP_ACL_COMMIT) begin
        a.op = ACL_OP_COMMIT;
        return a;
      end
      a.op = (c.opcode == OP_ACL_ADD) ? ACL_OP_ADD : ACL_OP_DEL;
      a.tuple = c.tuple;
      a.key.vrf = c.vrf;
      a.key.fam = c.fam;
      a.key.src = ref_address(c.fam, c.src);
      a.key.dst = ref_address(c.fam, c.dst);
      a.key.sport = c.sport;
      a.key.dport = c.dport;
      a.key.proto = c.proto;
      a.key.dscp = c.dscp;
      a.mask.vrf_exact = c.vrf_exact;
      a.mask.src_len = c.src_len;
      a.mask.dst_len = c.dst_len;
      a.mask.sport_len = c.sport_len;
      a.mask.dport_len = c.dport_len;
      a.mask.proto_exact = c.proto_exact;
      a.mask.dscp_exact = c.dscp_exact;
      if (a.op == ACL_OP_ADD) begin
        a.prio   = c.prio;
        a.rule   = c.rule;
        a.action = c.action;
      end
      return a;
    endfunction

    // Packing as in the interface specification. With noise set, every
    // reserved or unused bit is filled with random data.
    static task automatic pack(input command_t c, output bit [127:0] beats[$]);
      bit [127:0] beat;
      beats = {};
      beat = c.noise ? random128() : '0;
      beat[7:0] = c.opcode;
      beat[23:8] = c.tag;
      if (is_route(c.opcode)) begin
        beat[39:28] = c.vrf;
        beat[40] = c.fam;
        beat[55:48] = c.len;
        if (c.opcode == OP_ROUTE_ADD) beat[83:64] = c.nh;
        beats.push_back(beat);
        beats.push_back(c.src);
      end else if (is_acl_stage(c.opcode)) begin
        beat[27:24] = c.tuple;
        beat[39:28] = c.vrf;
        beat[40] = c.fam;
        if (c.opcode == OP_ACL_ADD) begin
          beat[63:48] = c.prio;
          beat[79:64] = c.rule;
          beat[83:80] = c.action;
        end
        beat[95:88]  = c.proto;
        beat[101:96] = c.dscp;
        beats.push_back(beat);
        beats.push_back(c.src);
        beats.push_back(c.dst);
        beat = c.noise ? random128() : '0;
        beat[15:0] = c.sport;
        beat[31:16] = c.dport;
        beat[39:32] = c.src_len;
        beat[47:40] = c.dst_len;
        beat[52:48] = c.sport_len;
        beat[60:56] = c.dport_len;
        beat[64] = c.vrf_exact;
        beat[65] = c.proto_exact;
        beat[66] = c.dscp_exact;
        beats.push_back(beat);
      end else begin
        beats.push_back(beat);
      end

      // Framing faults
      if (c.frame == FRAME_SHORT) begin
        void'(beats.pop_back());
      end else if (c.frame == FRAME_LONG || beats_needed(c.opcode) == 0) begin
        for (int i = 0; i < c.extra_beats; i++) beats.push_back(random128());
      end
    endtask

    static function automatic bit [15:0] take_tag();
      next_tag++;
      return next_tag;
    endfunction

    // Command generators
    static function automatic command_t blank_command(input bit [7:0] opcode);
      command_t c;
      c = '{frame: FRAME_GOOD, default: '0};
      c.opcode = opcode;
      c.tag = take_tag();
      c.frame = FRAME_GOOD;
      return c;
    endfunction

    static function automatic command_t random_route();
      command_t c;
      c = blank_command(chance(60) ? OP_ROUTE_ADD : OP_ROUTE_DEL);
      c.vrf = 12'($urandom_range(NUM_VRF - 1));
      c.fam = 1'($urandom_range(1));
      c.src = random128();
      c.nh = 20'($urandom());
      if (c.fam == FAM_V4) begin
        c.len = 8'($urandom_range(32));
      end else begin
        c.len = chance(20) ? 8'd128 : 8'($urandom_range(64));
      end
      c.noise = chance(30);
      return c;
    endfunction

    static function automatic command_t random_acl();
      command_t c;
      int addr_max;
      c = blank_command(chance(60) ? OP_ACL_ADD : OP_ACL_DEL);
      c.tuple = 4'($urandom_range(NUM_TUPLES - 1));
      c.vrf = 12'($urandom_range(NUM_VRF - 1));
      c.fam = 1'($urandom_range(1));
      addr_max = (c.fam == FAM_V4) ? 32 : 128;
      c.prio = 16'($urandom());
      c.rule = 16'($urandom());
      c.action = 4'($urandom());
      c.proto = 8'($urandom());
      c.dscp = 6'($urandom());
      c.src = random128();
      c.dst = random128();
      c.sport = 16'($urandom());
      c.dport = 16'($urandom());
      c.src_len = 8'($urandom_range(addr_max));
      c.dst_len = 8'($urandom_range(addr_max));
      c.sport_len = 5'($urandom_range(16));
      c.dport_len = 5'($urandom_range(16));
      c.vrf_exact = 1'($urandom_range(1));
      c.proto_exact = 1'($urandom_range(1));
      c.dscp_exact = 1'($urandom_range(1));
      c.noise = chance(30);
      return c;
    endfunction

    static function automatic command_t random_commit();
      command_t c;
      c = blank_command(OP_ACL_COMMIT);
      c.noise = chance(30);
      return c;
    endfunction

    // One argument broken at random
    static function automatic command_t random_bad_args();
      command_t c;
      int choice;
      if (chance(50)) begin
        c = random_route();
        choice = $urandom_range(3);
        if (choice == 0 && NUM_VRF < 4096) begin
          c.vrf = 12'($urandom_range(4095, NUM_VRF));
        end else if (c.fam == FAM_V4) begin
          c.len = 8'($urandom_range(255, 33));
        end else begin
          c.len = chance(50) ? 8'($urandom_range(127, 65)) : 8'($urandom_range(255, 129));
        end
      end else begin
        c = random_acl();
        choice = $urandom_range(4);
        if (choice == 0 && NUM_VRF < 4096) begin
          c.vrf = 12'($urandom_range(4095, NUM_VRF));
        end else if (choice == 1 && NUM_TUPLES < 16) begin
          c.tuple = 4'($urandom_range(15, NUM_TUPLES));
        end else if (choice <= 2) begin
          c.src_len = 8'($urandom_range(255, (c.fam == FAM_V4) ? 33 : 129));
        end else if (choice == 3) begin
          c.dst_len = 8'($urandom_range(255, (c.fam == FAM_V4) ? 33 : 129));
        end else if (chance(50)) begin
          c.sport_len = 5'($urandom_range(31, 17));
        end else begin
          c.dport_len = 5'($urandom_range(31, 17));
        end
      end
      return c;
    endfunction

    static function automatic command_t random_bad_frame();
      command_t c;
      case ($urandom_range(
          3
      ))
        0: c = random_route();
        1: c = random_acl();
        2: c = random_commit();
        default: begin
          c = random_route();
          c.opcode = chance(50) ? 8'h00 : 8'($urandom_range(255, 6));
        end
      endcase
      c.extra_beats = $urandom_range(3, 1);
      if (beats_needed(c.opcode) > 1 && chance(50)) begin
        c.frame = FRAME_SHORT;
      end else if (beats_needed(c.opcode) > 0) begin
        c.frame = FRAME_LONG;
      end
      return c;
    endfunction

    static function automatic command_t random_command();
      int pick;
      pick = $urandom_range(99);
      if (pick < 32) return random_route();
      if (pick < 62) return random_acl();
      if (pick < 72) return random_commit();
      if (pick < 86) return random_bad_args();
      return random_bad_frame();
    endfunction

    // Command driver
    // Drivers change inputs with blocking assignments just after the falling edge
    // and sample handshakes on the rising edge, so every task starts and ends
    // just after a falling edge.
    static task automatic send_beats(input bit [127:0] beats[$]);
      foreach (beats[i]) begin
        if (chance(gap_percent)) begin
          cmd_tvalid = 1'b0;
          repeat ($urandom_range(4, 1)) @(negedge clk);
        end
        cmd_tvalid = 1'b1;
        cmd_tdata  = beats[i];
        cmd_tlast  = i == beats.size() - 1;
        do @(posedge clk); while (!cmd_tready && rst_n);
        @(negedge clk);
        if (!rst_n) break;
      end
      cmd_tvalid = 1'b0;
      cmd_tlast  = 1'b0;
      cmd_tdata  = random128();
    endtask

    static task automatic expect_command(input command_t c);
      expect_t e;
      bit good;
      good = frame_ok(c) && ref_args_ok(c);
      e.tag = c.tag;
      e.opcode = c.opcode;
      e.kind = KIND_INVALID;
      if (good && is_route(c.opcode)) begin
        e.kind = KIND_ROUTE;
        route_expect_q.push_back(ref_route(c));
      end else if (good) begin
        e.kind = KIND_ACL;
        acl_expect_q.push_back(ref_acl(c));
      end
      if (!frame_ok(c)) malformed_count++;
      expect_q.push_back(e);
    endtask

    static task automatic send_command(input command_t c);
      bit [127:0] beats[$];
      pack(c, beats);
      expect_command(c);
      send_beats(beats);
    endtask

    // AXI4-Lite master
    static task automatic axil_address(input bit [11:0] addr);
      axil_awvalid = 1'b1;
      axil_awaddr  = addr;
      do @(posedge clk); while (!axil_awready);
      @(negedge clk);
      axil_awvalid = 1'b0;
    endtask

    static task automatic axil_data(input bit [31:0] data, input bit [3:0] strb);
      axil_wvalid = 1'b1;
      axil_wdata  = data;
      axil_wstrb  = strb;
      do @(posedge clk); while (!axil_wready);
      @(negedge clk);
      axil_wvalid = 1'b0;
    endtask

    // Address and data go together, address first or data first
    static task automatic axil_write(input bit [11:0] addr, input bit [31:0] data,
                                     input bit [3:0] strb, output bit [1:0] resp);
      case ($urandom_range(
          2
      ))
        0: begin
          fork
            axil_address(addr);
            axil_data(data, strb);
          join
        end
        1: begin
          axil_address(addr);
          repeat ($urandom_range(3)) @(negedge clk);
          axil_data(data, strb);
        end
        default: begin
          axil_data(data, strb);
          repeat ($urandom_range(3)) @(negedge clk);
          axil_address(addr);
        end
      endcase
      while (!axil_bvalid) @(negedge clk);
      repeat ($urandom_range(2)) @(negedge clk);
      axil_bready = 1'b1;
      @(posedge clk);
      resp = axil_bresp;
      @(negedge clk);
      axil_bready = 1'b0;
    endtask

    static task automatic axil_read(input bit [11:0] addr, output bit [31:0] data);
      axil_arvalid = 1'b1;
      axil_araddr  = addr;
      do @(posedge clk); while (!axil_arready);
      @(negedge clk);
      axil_arvalid = 1'b0;
      while (!axil_rvalid) @(negedge clk);
      repeat ($urandom_range(2)) @(negedge clk);
      axil_rready = 1'b1;
      @(posedge clk);
      data = axil_rdata;
      if (axil_rresp != OKAY) fail($sformatf("read of %h answered %b", addr, axil_rresp));
      @(negedge clk);
      axil_rready = 1'b0;
    endtask

    static task automatic expect_read(input bit [11:0] addr, input bit [31:0] expected);
      bit [31:0] data;
      axil_read(addr, data);
      if (data != expected)
        fail($sformatf("register %h reads %h, expected %h", addr, data, expected));
    endtask

    static task automatic expect_write(input bit [11:0] addr, input bit [31:0] data,
                                       input bit [3:0] strb, input bit [1:0] expected);
      bit [1:0] resp;
      axil_write(addr, data, strb, resp);
      if (resp != expected) fail($sformatf("write of %h answered %b", addr, resp));
    endtask

    // Flow helpers
    static task automatic drain();
      int waited;
      waited = 0;
      while ((expect_q.size() != 0 || cpl_tvalid) && waited < DRAIN_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      if (waited >= DRAIN_LIMIT) fail($sformatf("%0d completions never arrived", expect_q.size()));
      repeat (4) @(negedge clk);
    endtask

    static task automatic quiet_strobes();
      strobes_on = 1'b0;
      repeat (3) @(negedge clk);
    endtask

    static task automatic check_counters();
      quiet_strobes();
      expect_read(ADDR_LOOKUPS, lookup_count);
      expect_read(ADDR_WALKS, walk_count);
      expect_read(ADDR_BUBBLES, bubble_count);
      expect_read(ADDR_MALFORMED, malformed_count);
      for (int s = 0; s < 5; s++) expect_read(ADDR_CPL_OK + 12'(4 * s), cpl_count[s]);
      expect_read(ADDR_LAST_ERROR, {4'b0, last_error});
    endtask

    static task automatic clear_model();
      expect_q.delete();
      route_expect_q.delete();
      acl_expect_q.delete();
      route_status_q.delete();
      acl_status_q.delete();
      for (int s = 0; s < 5; s++) cpl_count[s] = 0;
      malformed_count = 0;
      lookup_count = 0;
      walk_count = 0;
      bubble_count = 0;
    endtask

    static task automatic random_settings();
      gap_percent = $urandom_range(40);
      cpl_ready_percent = $urandom_range(100, 20);
      route_take_percent = $urandom_range(100, 10);
      route_done_percent = $urandom_range(60, 2);
      acl_take_percent = $urandom_range(100, 10);
      acl_done_percent = $urandom_range(60, 2);
    endtask

    static task automatic fast_settings();
      gap_percent = 0;
      cpl_ready_percent = 100;
      route_take_percent = 100;
      route_done_percent = 100;
      acl_take_percent = 100;
      acl_done_percent = 100;
    endtask

    // Tests
    static task automatic test_reset_and_init();
      bit [31:0] data;
      bit [127:0] beats[$];
      command_t c;
      int waited;
      $display("test: reset and initialization");
      c = random_commit();
      pack(c, beats);
      expect_command(c);
      cmd_tvalid = 1'b1;
      cmd_tdata  = beats[0];
      cmd_tlast  = 1'b1;

      // A read waiting through reset completes once reset ends
      fork
        axil_read(ADDR_STATUS, data);
        begin
          repeat (5) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      if (data != 32'h0) fail("STATUS shows init done too early");

      repeat (40) @(negedge clk);
      if (cmd_tready) fail("cmd_tready high before init_done");
      init_done = 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!cmd_tready);
      @(negedge clk);
      if (waited > 2) fail("cmd_tready late after init_done");
      cmd_tvalid = 1'b0;
      cmd_tlast  = 1'b0;
      drain();
      expect_read(ADDR_STATUS, 32'h1);
      expect_read(ADDR_CONTROL, 32'h0);
    endtask

    static task automatic test_registers();
      bit [11:0] unmapped[] = '{
          12'h018,
          12'h01C,
          12'h044,
          12'h048,
          12'h04C,
          12'h068,
          12'h0FC,
          12'h144,
          12'h148,
          12'h800,
          12'hFFC
      };
      $display("test: registers");
      expect_read(ADDR_ID, 32'h4252_4C4D);
      expect_read(ADDR_VERSION, {16'd1, 16'd0});
      expect_read(ADDR_BUILD0, {7'b0, 1'(BUILD_LARGE), 8'(NUM_TUPLES), 16'(NUM_VRF)});
      expect_read(ADDR_BUILD1, {8'($clog2(RES_WORDS)), 8'($clog2(ACL_BUCKETS)),
                                8'($clog2(HOST_BUCKETS)), 8'(brl_ref_pkg::LOOKUP_LATENCY)});
      foreach (unmapped[i]) expect_read(unmapped[i], '0);

      // Status bits
      for (int pattern = 0; pattern < 16; pattern++) begin
        lpmupd_busy = pattern[0];
        aclupd_busy = pattern[1];
        aclupd_version = pattern[2];
        aclupd_cleanup = pattern[3];
        expect_read(ADDR_STATUS, {27'b0, 4'(pattern), 1'b1});
      end

      // Occupancy
      lpmupd_cmd_stats = $bits(lpm_stats_t)'({$urandom(), $urandom(), $urandom()});
      aclupd_cmd_stats = $bits(acl_stats_t)'({$urandom(), $urandom()});
      for (int n = 0; n < ALLOC_BANKS; n++) begin
        alloc_cmd_free_words[n] = COUNT_W'($urandom());
        alloc_cmd_largest_class[n] = CLASS_W'($urandom_range(0, PAGE_GRANULES));
      end
      @(negedge clk);
      expect_read(ADDR_ROUTES_V4, 32'(lpmupd_cmd_stats.routes_v4));
      expect_read(ADDR_ROUTES_V6, 32'(lpmupd_cmd_stats.routes_v6));
      expect_read(ADDR_HOST_ROUTES, 32'(lpmupd_cmd_stats.host_routes));
      expect_read(ADDR_ACL_V0, 32'(aclupd_cmd_stats.entries_v0));
      expect_read(ADDR_ACL_V1, 32'(aclupd_cmd_stats.entries_v1));
      for (int n = 0; n < ALLOC_BANKS; n++) begin
        expect_read(ADDR_FREE_WORDS + 12'(4 * n), 32'(alloc_cmd_free_words[n]));
        expect_read(ADDR_LARGEST_CLASS + 12'(4 * n), 32'(alloc_cmd_largest_class[n]));
      end
      expect_read(ADDR_LARGEST_CLASS + 12'(4 * ALLOC_BANKS), 32'h0);

      // CONTROL and wstrb
      expect_write(ADDR_CONTROL, 32'h0000_0005, 4'hF, OKAY);
      expect_read(ADDR_CONTROL, 32'h5);
      if (cmd_default_action != 4'h5) fail("default action not driven");
      expect_write(ADDR_CONTROL, 32'h0000_000A, 4'h0, OKAY);
      expect_read(ADDR_CONTROL, 32'h5);
      expect_write(ADDR_CONTROL, 32'h0000_000A, 4'hE, OKAY);
      expect_read(ADDR_CONTROL, 32'h5);
      expect_write(ADDR_CONTROL, 32'hFFFF_FEF3, 4'h1, OKAY);
      expect_read(ADDR_CONTROL, 32'h3);
      if (cmd_default_action != 4'h3) fail("default action not driven");

      // Writes elsewhere change nothing
      expect_write(ADDR_ID, 32'h0, 4'hF, SLVERR);
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 4'hF, SLVERR);
      expect_write(ADDR_LOOKUPS, 32'h0, 4'hF, SLVERR);
      expect_write(ADDR_CONTROL + 12'h4, 32'hFFFF_FFFF, 4'hF, SLVERR);
      expect_write(12'hFFC, 32'hFFFF_FFFF, 4'hF, SLVERR);
      foreach (unmapped[i]) expect_write(unmapped[i], 32'h0000_0100, 4'hF, SLVERR);
      expect_read(ADDR_ID, 32'h4252_4C4D);
      expect_read(ADDR_CONTROL, 32'h3);
      check_counters();

      // Counter clear honors wstrb and leaves the action alone
      strobes_on = 1'b1;
      repeat (50) @(negedge clk);
      quiet_strobes();
      expect_write(ADDR_CONTROL, 32'h0000_0107, 4'h1, OKAY);
      check_counters();
      expect_read(ADDR_CONTROL, 32'h7);
      expect_write(ADDR_CONTROL, 32'h0000_0100, 4'h2, OKAY);
      clear_model();
      check_counters();
      expect_read(ADDR_CONTROL, 32'h7);
      expect_write(ADDR_CONTROL, 32'h0000_0000, 4'hF, OKAY);
    endtask

    static task automatic test_framing();
      command_t c;
      bit [7:0] opcodes[] = '{OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ACL_ADD, OP_ACL_DEL, OP_ACL_COMMIT};
      bit [7:0] unknown[] = '{8'h00, 8'h06, 8'h7F, 8'h80, 8'hFF};
      $display("test: framing");
      fast_settings();
      gap_percent = 20;
      foreach (opcodes[i]) begin
        for (int f = 0; f < 3; f++) begin
          case (opcodes[i])
            OP_ROUTE_ADD, OP_ROUTE_DEL: c = random_route();
            OP_ACL_ADD, OP_ACL_DEL: c = random_acl();
            default: c = random_commit();
          endcase
          c.opcode = opcodes[i];
          c.frame = f == 0 ? FRAME_GOOD : f == 1 ? FRAME_SHORT : FRAME_LONG;
          c.extra_beats = 1;
          if (c.frame == FRAME_SHORT && beats_needed(c.opcode) == 1) continue;
          send_command(c);
          c.tag = take_tag();
          c.extra_beats = 3;
          if (c.frame == FRAME_LONG) send_command(c);
        end
      end
      foreach (unknown[i]) begin
        for (int n = 1; n <= CMD_BEATS_MAX; n++) begin
          c = random_route();
          c.opcode = unknown[i];
          c.extra_beats = n - 1;
          send_command(c);
        end
      end

      // Packets far past their length
      foreach (opcodes[i]) begin
        c = random_route();
        c.opcode = opcodes[i];
        c.frame = FRAME_LONG;
        c.extra_beats = $urandom_range(20, 8);
        send_command(c);
        send_command(random_command());
      end

      // Back to back, no gaps
      gap_percent = 0;
      for (int i = 0; i < 40; i++) send_command(random_bad_frame());
      for (int i = 0; i < 40; i++)
        send_command((i % 2 == 1) ? random_bad_frame() : random_command());
      drain();
      check_counters();
    endtask

    static task automatic test_arguments();
      command_t c;
      int v4_lengths[] = '{0, 1, 31, 32, 33, 64, 128, 255};
      int v6_lengths[] = '{0, 1, 63, 64, 65, 100, 127, 128, 129, 255};
      int addr_lengths[] = '{0, 32, 33, 64, 127, 128, 129, 255};
      int port_lengths[] = '{0, 15, 16, 17, 31};
      $display("test: argument checks");
      random_settings();

      // Route lengths per family
      foreach (v4_lengths[i]) begin
        c = random_route();
        c.fam = FAM_V4;
        c.len = 8'(v4_lengths[i]);
        send_command(c);
      end
      foreach (v6_lengths[i]) begin
        c = random_route();
        c.fam = FAM_V6;
        c.len = 8'(v6_lengths[i]);
        send_command(c);
      end

      // VRF and tuple range
      for (int v = 0; v < 4; v++) begin
        c = (v % 2) != 0 ? random_route() : random_acl();
        c.vrf = (v < 2) ? 12'(NUM_VRF - 1) : 12'(NUM_VRF);
        if (NUM_VRF == 4096 && v >= 2) c.vrf = 12'hFFF;
        send_command(c);
      end
      for (int t = 0; t < 16; t++) begin
        c = random_acl();
        c.tuple = 4'(t);
        send_command(c);
      end

      // ACL lengths per family, on either address and either port
      for (int fam = 0; fam < 2; fam++) begin
        foreach (addr_lengths[i]) begin
          c = random_acl();
          c.fam = 1'(fam);
          c.src_len = 8'(addr_lengths[i]);
          c.dst_len = 8'(fam != 0 ? 128 : 32);
          send_command(c);
          c = random_acl();
          c.fam = 1'(fam);
          c.src_len = 8'(fam != 0 ? 128 : 32);
          c.dst_len = 8'(addr_lengths[i]);
          send_command(c);
        end
      end
      foreach (port_lengths[i]) begin
        c = random_acl();
        c.sport_len = 5'(port_lengths[i]);
        c.dport_len = 5'd16;
        send_command(c);
        c = random_acl();
        c.sport_len = 5'd16;
        c.dport_len = 5'(port_lengths[i]);
        send_command(c);
      end

      // Stage delete ignores priority, rule and action, commit ignores all
      c = random_acl();
      c.opcode = OP_ACL_DEL;
      c.noise = 1'b1;
      send_command(c);
      c = random_commit();
      c.noise = 1'b1;
      send_command(c);
      for (int i = 0; i < 100; i++) send_command(random_bad_args());
      drain();
      check_counters();
    endtask

    static task automatic test_random();
      $display("test: random traffic");
      strobes_on = 1'b1;
      for (int i = 0; i < RANDOM_COMMANDS; i++) begin
        if (i % 500 == 0) random_settings();
        send_command(random_command());
      end
      drain();
      check_counters();
    endtask

    static task automatic test_backpressure();
      int accepted_before;
      $display("test: completion backpressure");
      fast_settings();
      cpl_ready_percent = 0;
      tready_low_max = 0;
      fork
        begin
          for (int i = 0; i < 80; i++) send_command(random_command());
        end
        begin
          while (tready_low_max < 200) @(negedge clk);
          accepted_before   = expect_q.size();
          cpl_ready_percent = 30;
        end
      join
      // Order FIFO, completion FIFO, the held packet and the one being sent
      if (accepted_before > 16 + 2 + 1 + 1) begin
        fail($sformatf("%0d commands taken while stalled", accepted_before));
      end
      drain();
      check_counters();
    endtask

    static task automatic test_reset_in_traffic();
      bit generator_done;
      $display("test: reset in mid-traffic");
      random_settings();
      strobes_on = 1'b1;
      generator_done = 1'b0;
      fork
        begin
          for (int i = 0; i < 400 && rst_n; i++) send_command(random_command());
          generator_done = 1'b1;
        end
      join_none
      repeat ($urandom_range(900, 300)) @(negedge clk);
      #2 rst_n = 1'b0;
      init_done = 1'b0;
      @(negedge clk);
      wait (generator_done);
      strobes_on = 1'b0;
      repeat (4) @(negedge clk);
      clear_model();
      last_error = '0;

      // A read presented in the first clock after reset
      rst_n = 1'b1;
      fork
        expect_read(ADDR_ID, 32'h4252_4C4D);
        expect_write(ADDR_CONTROL, 32'h0000_0009, 4'h1, OKAY);
      join
      expect_read(ADDR_CONTROL, 32'h9);
      expect_write(ADDR_CONTROL, 32'h0000_0000, 4'h1, OKAY);

      repeat (20) @(negedge clk);
      if (cmd_tready) fail("cmd_tready high during initialization");
      expect_read(ADDR_STATUS, {
                  27'b0, aclupd_cleanup, aclupd_version, aclupd_busy, lpmupd_busy, 1'b0});
      expect_read(ADDR_CONTROL, 32'h0);
      check_counters();
      init_done = 1'b1;
      repeat (3) @(negedge clk);
      strobes_on = 1'b1;
      for (int i = 0; i < 300; i++) send_command(random_command());
      drain();
      check_counters();
    endtask

  endclass
  /* verilator lint_on DECLFILENAME */

  // Route engine stand-in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpmupd_cmd_ready       <= 1'b0;
      lpmupd_cmd_done_valid  <= 1'b0;
      lpmupd_cmd_done_status <= STATUS_OK;
      route_engine_q.delete();
    end else begin
      if (cmd_lpmupd_valid && lpmupd_cmd_ready) begin
        if (route_expect_q.size() == 0) begin
          test_program::fail("route command with nothing expected");
        end else if (cmd_lpmupd_cmd != route_expect_q[0]) begin
          test_program::fail($sformatf(
                             "route command %h, expected %h", cmd_lpmupd_cmd, route_expect_q[0]));
          void'(route_expect_q.pop_front());
        end else begin
          void'(route_expect_q.pop_front());
        end
        route_engine_q.push_back(cmd_lpmupd_cmd);
      end
      lpmupd_cmd_ready <= test_program::chance(route_take_percent);

      if (lpmupd_cmd_done_valid && cmd_lpmupd_done_ready) begin
        route_status_q.push_back(lpmupd_cmd_done_status);
        void'(route_engine_q.pop_front());
        lpmupd_cmd_done_valid <= 1'b0;
      end else if (!lpmupd_cmd_done_valid && route_engine_q.size() > 0) begin
        if (test_program::chance(route_done_percent)) begin
          lpmupd_cmd_done_valid  <= 1'b1;
          lpmupd_cmd_done_status <= test_program::route_answer(route_engine_q[0]);
        end
      end
    end
  end

  // ACL engine stand-in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aclupd_cmd_ready       <= 1'b0;
      aclupd_cmd_done_valid  <= 1'b0;
      aclupd_cmd_done_status <= STATUS_OK;
      acl_engine_q.delete();
    end else begin
      if (cmd_aclupd_valid && aclupd_cmd_ready) begin
        if (acl_expect_q.size() == 0) begin
          test_program::fail("ACL command with nothing expected");
        end else if (cmd_aclupd_cmd != acl_expect_q[0]) begin
          test_program::fail($sformatf(
                             "ACL command %h, expected %h", cmd_aclupd_cmd, acl_expect_q[0]));
          void'(acl_expect_q.pop_front());
        end else begin
          void'(acl_expect_q.pop_front());
        end
        acl_engine_q.push_back(cmd_aclupd_cmd);
      end
      aclupd_cmd_ready <= test_program::chance(acl_take_percent);

      if (aclupd_cmd_done_valid && cmd_aclupd_done_ready) begin
        acl_status_q.push_back(aclupd_cmd_done_status);
        void'(acl_engine_q.pop_front());
        aclupd_cmd_done_valid <= 1'b0;
      end else if (!aclupd_cmd_done_valid && acl_engine_q.size() > 0) begin
        if (test_program::chance(acl_done_percent)) begin
          aclupd_cmd_done_valid  <= 1'b1;
          aclupd_cmd_done_status <= test_program::acl_answer(acl_engine_q[0]);
        end
      end
    end
  end

  // Completion monitor
  initial
    forever begin
      @(posedge clk);
      cycle++;
      cpl_tready <= test_program::chance(cpl_ready_percent);
      if (rst_n && cpl_tvalid && cpl_tready) begin
        expect_t e;
        status_e status;
        if (expect_q.size() == 0) begin
          test_program::fail($sformatf("unexpected completion %h", cpl_tdata));
        end else begin
          e = expect_q.pop_front();
          status = STATUS_INVALID;
          if (e.kind == KIND_ROUTE) begin
            if (route_status_q.size() == 0)
              test_program::fail("route completion before the engine finished");
            else status = route_status_q.pop_front();
          end else if (e.kind == KIND_ACL) begin
            if (acl_status_q.size() == 0)
              test_program::fail("ACL completion before the engine finished");
            else status = acl_status_q.pop_front();
          end
          if (cpl_tdata != {36'b0, 4'(status), e.opcode, e.tag} || !cpl_tlast) begin
            test_program::fail($sformatf(
                               "completion %h, expected tag %h opcode %h status %0d",
                               cpl_tdata,
                               e.tag,
                               e.opcode,
                               status
                               ));
          end
          cpl_count[int'(status)]++;
          cpl_total[int'(status)]++;
          if (status != STATUS_OK) last_error = {4'(status), e.opcode, e.tag};
        end
      end
    end

  // Counter strobes
  initial
    forever begin
      @(posedge clk);
      if (rst_n && key_cmd_lookup_strobe) lookup_count++;
      if (rst_n && key_cmd_walk_strobe) walk_count++;
      if (rst_n && arb_cmd_bubble_strobe) bubble_count++;
      key_cmd_lookup_strobe <= strobes_on && test_program::chance(70);
      key_cmd_walk_strobe   <= strobes_on && test_program::chance(10);
      arb_cmd_bubble_strobe <= strobes_on && test_program::chance(3);
    end

  // Port rules seen from outside
  initial
    forever begin
      @(posedge clk);
      init_done_q <= rst_n && init_done;
      if (!rst_n) begin
        if (cmd_tready || cpl_tvalid || axil_awready || axil_wready || axil_arready || axil_bvalid
          || axil_rvalid || cmd_lpmupd_valid || cmd_aclupd_valid) begin
          test_program::fail("ready or valid high in reset");
        end
      end else if (cmd_tready && !init_done_q) begin
        test_program::fail("cmd_tready high before init_done");
      end
      if (rst_n && cmd_tvalid && !cmd_tready) begin
        tready_low_run++;
        if (tready_low_run > tready_low_max) tready_low_max = tready_low_run;
      end else begin
        tready_low_run = 0;
      end
    end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("ERROR: time limit reached");
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    next_tag = 16'($urandom());
    cycle = 0;
    rst_n = 1'b1;
    init_done = 1'b0;
    cmd_tvalid = 1'b0;
    cmd_tdata = '0;
    cmd_tlast = 1'b0;
    axil_awvalid = 1'b0;
    axil_awaddr = '0;
    axil_wvalid = 1'b0;
    axil_wdata = '0;
    axil_wstrb = '0;
    axil_bready = 1'b0;
    axil_arvalid = 1'b0;
    axil_araddr = '0;
    axil_rready = 1'b0;
    lpmupd_busy = 1'b0;
    aclupd_busy = 1'b0;
    aclupd_cleanup = 1'b0;
    aclupd_version = 1'b0;
    lpmupd_cmd_stats = '0;
    aclupd_cmd_stats = '0;
    alloc_cmd_free_words = '0;
    alloc_cmd_largest_class = '0;
    strobes_on = 1'b0;
    tready_low_run = 0;
    tready_low_max = 0;
    test_program::clear_model();
    last_error = '0;
    test_program::fast_settings();
    for (int s = 0; s < 5; s++) cpl_total[s] = 0;

    // Reset is asserted before the first clock edge, as at power-up
    #1 rst_n = 1'b0;
    @(negedge clk);

    test_program::test_reset_and_init();
    test_program::test_registers();
    test_program::test_framing();
    test_program::test_arguments();
    test_program::test_random();
    test_program::test_backpressure();
    test_program::test_reset_in_traffic();

    $display("completions: ok %0d, full %0d, not found %0d, duplicate %0d, invalid %0d",
             cpl_total[0], cpl_total[1], cpl_total[2], cpl_total[3], cpl_total[4]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
