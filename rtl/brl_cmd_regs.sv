// AXI4-Lite register block of brl_cmd
module brl_cmd_regs
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The byte offset is ignored because registers are word aligned. CONTROL is
    // the only writable register and has bits in the two lower bytes alone.
    // verilator lint_off UNUSEDSIGNAL
    input  logic        axil_awvalid,
    output logic        axil_awready,
    input  logic [11:0] axil_awaddr,
    input  logic        axil_wvalid,
    output logic        axil_wready,
    input  logic [31:0] axil_wdata,
    input  logic [ 3:0] axil_wstrb,
    // verilator lint_on UNUSEDSIGNAL
    output logic        axil_bvalid,
    input  logic        axil_bready,
    output logic [ 1:0] axil_bresp,
    input  logic        axil_arvalid,
    output logic        axil_arready,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [11:0] axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    output logic        axil_rvalid,
    input  logic        axil_rready,
    output logic [31:0] axil_rdata,
    output logic [ 1:0] axil_rresp,

    // Counter events
    input logic                   malformed,
    input logic                   cpl_leave,
    input status_e                cpl_status,
    input logic    [OPCODE_W-1:0] cpl_opcode,
    input logic    [   TAG_W-1:0] cpl_tag,
    input logic                   key_cmd_lookup_strobe,
    input logic                   key_cmd_walk_strobe,
    input logic                   arb_cmd_bubble_strobe,

    // Status and occupancy
    input logic              run,
    input logic              lpmupd_busy,
    input logic              aclupd_busy,
    input logic              aclupd_cleanup,
    input logic              aclupd_version,
    input lpm_stats_t        lpmupd_cmd_stats,
    input acl_stats_t        aclupd_cmd_stats,
    input alloc_free_words_t alloc_cmd_free_words,
    input alloc_class_t      alloc_cmd_largest_class,

    output logic [ACTION_W-1:0] cmd_default_action
);

  // Register map
  localparam int REG_AW = 10;
  localparam logic [REG_AW-1:0] REG_ID = 10'h000;
  localparam logic [REG_AW-1:0] REG_VERSION = 10'h001;
  localparam logic [REG_AW-1:0] REG_BUILD0 = 10'h002;
  localparam logic [REG_AW-1:0] REG_BUILD1 = 10'h003;
  localparam logic [REG_AW-1:0] REG_STATUS = 10'h004;
  localparam logic [REG_AW-1:0] REG_CONTROL = 10'h005;
  localparam logic [REG_AW-1:0] REG_COUNTERS = 10'h008;
  localparam logic [REG_AW-1:0] REG_ROUTES_V4 = 10'h014;
  localparam logic [REG_AW-1:0] REG_ROUTES_V6 = 10'h015;
  localparam logic [REG_AW-1:0] REG_HOST_ROUTES = 10'h016;
  localparam logic [REG_AW-1:0] REG_ACL_V0 = 10'h017;
  localparam logic [REG_AW-1:0] REG_ACL_V1 = 10'h018;
  localparam logic [REG_AW-1:0] REG_LAST_ERROR = 10'h019;
  localparam logic [REG_AW-1:0] REG_FREE_WORDS = 10'h040;
  localparam logic [REG_AW-1:0] REG_LARGEST_CLASS = 10'h060;

  localparam logic [31:0] ID_VALUE = 32'h4252_4C4D;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum int {
    COUNTER_LOOKUPS,
    COUNTER_WALKS,
    COUNTER_BUBBLES,
    COUNTER_MALFORMED,
    COUNTER_CPL_OK,
    COUNTER_CPL_FULL,
    COUNTER_CPL_NOTFOUND,
    COUNTER_CPL_DUPLICATE,
    COUNTER_CPL_INVALID,
    NUM_COUNTERS
  } counter_e;

  typedef struct packed {
    status_e             status;
    logic [OPCODE_W-1:0] opcode;
    logic [TAG_W-1:0]    tag;
  } error_t;

  logic                      axil_run_q;
  logic                      aw_held_q;
  logic   [      REG_AW-1:0] aw_word_q;
  logic                      w_held_q;
  logic   [    ACTION_W-1:0] w_action_q;
  logic                      w_action_en_q;
  logic                      w_clear_q;
  logic                      write_go;
  logic                      write_control;
  logic                      counter_clear;
  logic                      counter_clear_q;
  logic                      bvalid_q;
  logic   [             1:0] bresp_q;
  logic                      ar_held_q;
  logic   [      REG_AW-1:0] ar_word_q;
  logic                      rvalid_q;
  logic   [            31:0] rdata_q;
  logic   [            31:0] read_data;
  logic   [    ACTION_W-1:0] default_action_q;
  logic   [NUM_COUNTERS-1:0] counter_increment;
  logic   [            31:0] counter_q         [NUM_COUNTERS];
  error_t                    last_error_q;

  // Port run flag
  // The port takes transfers from the clock after this unit's reset ends, long before
  // initialization does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_run_q <= 1'b0;
    end else begin
      axil_run_q <= 1'b1;
    end
  end

  // AXI4-Lite write
  assign axil_awready = axil_run_q & ~aw_held_q & ~bvalid_q;
  assign axil_wready = axil_run_q & ~w_held_q & ~bvalid_q;
  assign axil_bvalid = bvalid_q;
  assign axil_bresp = bresp_q;
  assign write_go = aw_held_q & w_held_q;
  assign write_control = write_go & (aw_word_q == REG_CONTROL);
  assign counter_clear = write_control & w_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      if (axil_awvalid && axil_awready) begin
        aw_held_q <= 1'b1;
      end else if (write_go) begin
        aw_held_q <= 1'b0;
      end

      if (axil_wvalid && axil_wready) begin
        w_held_q <= 1'b1;
      end else if (write_go) begin
        w_held_q <= 1'b0;
      end

      if (write_go) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_control ? RESP_OKAY : RESP_SLVERR;
      end else if (axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // Write address and data
  always_ff @(posedge clk) begin
    if (axil_awvalid && axil_awready) begin
      aw_word_q <= axil_awaddr[11:2];
    end

    if (axil_wvalid && axil_wready) begin
      w_action_q    <= axil_wdata[ACTION_W-1:0];
      w_action_en_q <= axil_wstrb[0];
      w_clear_q     <= axil_wstrb[1] & axil_wdata[8];
    end
  end

  // Control register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_action_q <= '0;
    end else if (write_control && w_action_en_q) begin
      default_action_q <= w_action_q;
    end
  end

  assign cmd_default_action = default_action_q;

  // Event counters
  // A clear wins over an event in the same clock, which is then lost. The
  // lookup and walk strobes come one clock after intake, so we also drop them
  // in the clock after a clear, and a lookup taken with the clear is lost like
  // every other event of that clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_clear_q <= 1'b0;
    end else begin
      counter_clear_q <= counter_clear;
    end
  end

  always_comb begin
    counter_increment                        = '0;
    counter_increment[COUNTER_LOOKUPS]       = key_cmd_lookup_strobe & ~counter_clear_q;
    counter_increment[COUNTER_WALKS]         = key_cmd_walk_strobe & ~counter_clear_q;
    counter_increment[COUNTER_BUBBLES]       = arb_cmd_bubble_strobe;
    counter_increment[COUNTER_MALFORMED]     = malformed;
    counter_increment[COUNTER_CPL_OK]        = cpl_leave & (cpl_status == STATUS_OK);
    counter_increment[COUNTER_CPL_FULL]      = cpl_leave & (cpl_status == STATUS_TABLE_FULL);
    counter_increment[COUNTER_CPL_NOTFOUND]  = cpl_leave & (cpl_status == STATUS_NOT_FOUND);
    counter_increment[COUNTER_CPL_DUPLICATE] = cpl_leave & (cpl_status == STATUS_DUPLICATE);
    counter_increment[COUNTER_CPL_INVALID]   = cpl_leave & (cpl_status == STATUS_INVALID);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (counter_clear) begin
          counter_q[i] <= '0;
        end else if (counter_increment[i]) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // Last error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_error_q <= '0;
    end else if (cpl_leave && cpl_status != STATUS_OK) begin
      last_error_q <= '{status: cpl_status, opcode: cpl_opcode, tag: cpl_tag};
    end
  end

  // AXI4-Lite read
  assign axil_arready = axil_run_q & ~ar_held_q & ~rvalid_q;
  assign axil_rvalid  = rvalid_q;
  assign axil_rdata   = rdata_q;
  assign axil_rresp   = RESP_OKAY;

  // Read mux
  always_comb begin
    read_data = '0;
    unique case (ar_word_q)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_BUILD0: read_data = {7'b0, BUILD_LARGE, 8'(NUM_TUPLES), 16'(NUM_VRF)};
      REG_BUILD1: read_data = {8'(RES_AW), 8'(ACL_AW), 8'(HOST_AW), 8'(LOOKUP_LATENCY)};
      REG_STATUS: begin
        read_data = {27'b0, aclupd_cleanup, aclupd_version, aclupd_busy, lpmupd_busy, run};
      end
      REG_CONTROL: read_data = {28'b0, default_action_q};
      REG_ROUTES_V4: read_data = 32'(lpmupd_cmd_stats.routes_v4);
      REG_ROUTES_V6: read_data = 32'(lpmupd_cmd_stats.routes_v6);
      REG_HOST_ROUTES: read_data = 32'(lpmupd_cmd_stats.host_routes);
      REG_ACL_V0: read_data = 32'(aclupd_cmd_stats.entries_v0);
      REG_ACL_V1: read_data = 32'(aclupd_cmd_stats.entries_v1);
      REG_LAST_ERROR: read_data = 32'(last_error_q);
      default: begin
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (ar_word_q == REG_COUNTERS + REG_AW'(i)) begin
            read_data = counter_q[i];
          end
        end
        for (int n = 0; n < ALLOC_BANKS; n++) begin
          if (ar_word_q == REG_FREE_WORDS + REG_AW'(n)) begin
            read_data = 32'(alloc_cmd_free_words[n]);
          end
          if (ar_word_q == REG_LARGEST_CLASS + REG_AW'(n)) begin
            read_data = 32'(alloc_cmd_largest_class[n]);
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      if (axil_arvalid && axil_arready) begin
        ar_held_q <= 1'b1;
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
      end

      if (ar_held_q) begin
        rvalid_q <= 1'b1;
      end else if (axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Read address and data
  always_ff @(posedge clk) begin
    if (axil_arvalid && axil_arready) begin
      ar_word_q <= axil_araddr[11:2];
    end

    if (ar_held_q) begin
      rdata_q <= read_data;
    end
  end

endmodule
