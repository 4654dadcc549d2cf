// AXI4-Lite registers of Barite-TM: configuration with its checks, statistics
// counters, sticky errors and the interrupt. brl_tm_admit checks a class
// write against the cells that the reserves hold over one pass of its sweep,
// and we apply the write on its answer and respond once the admission logic
// has taken it in. The statistics counters are kept in brl_tm_csr_stats and
// read back over the register port.
module brl_tm_csr
  import brl_tm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Address bits [1:0] select a byte and are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic                     irq,
    output cfg_t                     cfg,
    input  logic                     buf_init_done,

    input logic  [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff,
    input logic  [NUM_PORTS-1:0]                  ing_csr_drop_valid,
    input drop_t [NUM_PORTS-1:0]                  ing_csr_drop,
    input logic                                   que_csr_enq_valid,
    // Only the queue and the length of a descriptor are counted
    // verilator lint_off UNUSEDSIGNAL
    input desc_t                                  que_csr_enq_desc,
    // verilator lint_on UNUSEDSIGNAL

    output logic                        csr_adm_occ_read,
    output logic       [OCC_ADDR_W-1:0] csr_adm_occ_addr,
    input  logic       [OCC_DATA_W-1:0] adm_csr_occ_data,
    output logic                        csr_adm_peak_clear,
    output logic                        csr_adm_check,
    output logic       [   CLASS_W-1:0] csr_adm_check_class,
    output class_cfg_t                  csr_adm_check_cfg,
    input  logic                        adm_csr_check_done,
    input  logic                        adm_csr_check_fits
);

  localparam int NUM_PAIRS = NUM_PORTS * NUM_CLASSES;
  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int COUNTER_W = 32;
  localparam int FIELD_W = 16;
  // Clocks from applying a class or xon offset write to its response. A class
  // write applies in the clock of done, D. The next pass issues entry 0 in
  // D - 1 and, with reads holding every fourth clock from D + 2, entry 31 by
  // D + 40, so S, the thresholds and xoff follow by D + 46, the clock after
  // the response. Decisions never set the wait. A request granted from D + 1
  // takes the new class fields, and the decisions use the new S from D + 44.
  // A pair whose sweep in D + 1 or D + 2 is skipped, because a decision has
  // just refreshed it with the old value, takes the new one at its next sweep
  // by D + 44. An xon offset applies in its merge clock and keeps one clock to
  // spare in the same way.
  localparam int SETTLE_CLOCKS = 44;
  localparam int SETTLE_W = $clog2(SETTLE_CLOCKS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [31:0] ID_VALUE = 32'h4252_544D;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic LARGE_BUILD = NUM_CELLS > 2048;

  // Register map, in words
  localparam logic [WORD_W-1:0] REG_ID = WORD_W'('h0000 >> 2);
  localparam logic [WORD_W-1:0] REG_VERSION = WORD_W'('h0004 >> 2);
  localparam logic [WORD_W-1:0] REG_BUILD = WORD_W'('h0008 >> 2);
  localparam logic [WORD_W-1:0] REG_STATUS = WORD_W'('h0010 >> 2);
  localparam logic [WORD_W-1:0] REG_CONTROL = WORD_W'('h0014 >> 2);
  localparam logic [WORD_W-1:0] REG_MTU = WORD_W'('h0018 >> 2);
  localparam logic [WORD_W-1:0] REG_XON_OFFSET = WORD_W'('h001C >> 2);
  localparam logic [WORD_W-1:0] REG_ERROR = WORD_W'('h0020 >> 2);
  localparam logic [WORD_W-1:0] REG_IRQ_MASK = WORD_W'('h0024 >> 2);
  localparam logic [WORD_W-1:0] REG_XOFF = WORD_W'('h0028 >> 2);
  // Class registers, 0x0100 to 0x017F, and quanta, 0x0200 to 0x027F
  localparam logic [WORD_W-1:0] REG_CLASS_BASE = WORD_W'('h0100 >> 2);
  localparam logic [WORD_W-1:0] REG_QUANTUM_BASE = WORD_W'('h0200 >> 2);
  // Counters at 0x1000 to 0x129B, occupancy at 0x2000 to 0x2293
  localparam logic [WORD_W-1:0] REG_QUEUE_PACKETS = WORD_W'('h1000 >> 2);
  localparam logic [WORD_W-1:0] REG_QUEUE_BYTES = WORD_W'('h1080 >> 2);
  localparam logic [WORD_W-1:0] REG_QUEUE_DROPS = WORD_W'('h1100 >> 2);
  localparam logic [WORD_W-1:0] REG_PAIR_XOFF = WORD_W'('h1180 >> 2);
  localparam logic [WORD_W-1:0] REG_PAIR_LOSSLESS = WORD_W'('h1200 >> 2);
  localparam logic [WORD_W-1:0] REG_DROPS = WORD_W'('h1280 >> 2);
  localparam logic [WORD_W-1:0] REG_OCC_BASE = WORD_W'('h2000 >> 2);
  localparam int OCC_WORDS = 5 * 32 + 5;

  // Class register fields
  localparam int CLASS_REG_MODE = 0;
  localparam int CLASS_REG_MIN = 1;
  localparam int CLASS_REG_RESERVE = 2;
  localparam int CLASS_REG_HEADROOM = 3;

  // Error bits
  localparam int ERROR_LOSSLESS = 0;
  localparam int ERROR_REFUSED = 1;
  localparam int ERROR_SATURATED = 2;
  localparam int NUM_ERRORS = 3;

  typedef enum logic [2:0] {
    WRITE_IDLE,
    WRITE_MERGE,
    WRITE_CHECK,
    WRITE_SETTLE,
    WRITE_RESPONSE
  } write_state_e;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_ISSUE,
    READ_CAPTURE,
    READ_RESPONSE
  } read_state_e;

  // Configuration
  cfg_t                             config_q;
  logic         [   NUM_ERRORS-1:0] error_q;
  logic         [   NUM_ERRORS-1:0] irq_mask_q;
  logic                             irq_q;

  // Write channel
  logic                             axil_run_q;
  write_state_e                     write_state_q;
  logic                             aw_held_q;
  logic         [       WORD_W-1:0] aw_word_q;
  logic                             w_held_q;
  logic         [  AXIL_DATA_W-1:0] w_data_q;
  logic         [AXIL_DATA_W/8-1:0] w_strb_q;
  logic                             bvalid_q;
  logic         [              1:0] bresp_q;
  logic         [  AXIL_DATA_W-1:0] write_old;
  logic                             write_apply;
  logic         [       WORD_W-1:0] config_select;
  logic         [  AXIL_DATA_W-1:0] write_mask;
  // No register has fields above bit 17
  // verilator lint_off UNUSEDSIGNAL
  logic         [  AXIL_DATA_W-1:0] write_value;
  // verilator lint_on UNUSEDSIGNAL
  logic                             write_go;
  logic                             write_is_class;
  logic                             write_is_quantum;
  logic         [      CLASS_W-1:0] write_class;
  logic         [              1:0] write_field;
  class_cfg_t                       write_class_cfg;
  logic                             write_bad_field;
  logic                             write_bad_reserve;
  logic                             write_lossless_check;
  logic                             refused_now;

  // Configuration check
  logic                             check_q;
  class_cfg_t                       check_new_q;
  logic         [      CLASS_W-1:0] check_class_q;
  logic         [     SETTLE_W-1:0] settle_q;

  // Read channel
  read_state_e                      read_state_q;
  logic         [       WORD_W-1:0] ar_word_q;
  logic         [  AXIL_DATA_W-1:0] rdata_q;
  logic         [  AXIL_DATA_W-1:0] read_value;
  logic         [  AXIL_DATA_W-1:0] read_config;
  logic                             read_is_occ;
  logic                             read_occ_issue;

  // Counter clears
  logic                             counter_clear;
  logic                             peak_clear;

  // Statistics read back
  logic         [    NUM_PAIRS-1:0] xoff_q;
  logic         [  2*COUNTER_W-1:0] enq_soft_read;
  logic                             enq_soft_stale_q;
  logic         [    COUNTER_W-1:0] admit_drop_soft_read;
  logic                             admit_drop_soft_stale_q;
  logic         [    COUNTER_W-1:0] xoff_soft_read;
  logic                             xoff_soft_stale_q;
  logic                             counter_saturated;

  // Port enable
  // No transfer is taken while the block is in reset, which the top's reset
  // synchronizer holds for a few clocks after rst_n rises.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_run_q <= 1'b0;
    end else begin
      axil_run_q <= 1'b1;
    end
  end

  // Write channel
  // The address and the data are taken separately and kept until both are
  // there. One write is handled at a time.
  assign s_axil_awready = axil_run_q && !aw_held_q && write_state_q == WRITE_IDLE;
  assign s_axil_wready = axil_run_q && !w_held_q && write_state_q == WRITE_IDLE;
  assign write_go = aw_held_q && w_held_q && write_state_q == WRITE_IDLE &&
      read_state_q != READ_ISSUE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
      end else if (write_go) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
      end else if (write_go) begin
        w_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_word_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // Merged write value
  for (genvar lane = 0; lane < AXIL_DATA_W / 8; lane++) begin : g_lane
    assign write_mask[lane*8+:8] = {8{w_strb_q[lane]}};
  end

  // The configuration read mux serves the write merge in WRITE_MERGE, where no
  // read can be capturing.
  assign write_apply = write_state_q == WRITE_MERGE;
  assign config_select = write_apply ? aw_word_q : ar_word_q;
  assign write_old = read_config;
  assign write_value = (write_old & ~write_mask) | (w_data_q & write_mask);
  assign write_is_class = aw_word_q[WORD_W-1:5] == REG_CLASS_BASE[WORD_W-1:5];
  assign write_is_quantum = aw_word_q[WORD_W-1:5] == REG_QUANTUM_BASE[WORD_W-1:5];
  assign write_class = aw_word_q[2+:CLASS_W];
  assign write_field = aw_word_q[1:0];

  // Class configuration with the written field
  always_comb begin
    write_class_cfg = config_q.class_cfg[write_class];
    write_bad_field = 1'b0;
    case (write_field)
      2'(CLASS_REG_MODE): begin
        write_class_cfg.lossless = write_value[0];
        write_class_cfg.strict = write_value[1];
        write_class_cfg.egress_alpha = write_value[4+:ALPHA_W];
        write_class_cfg.ingress_alpha = write_value[8+:ALPHA_W];
        write_bad_field = write_value[4+:ALPHA_W] > ALPHA_W'(ALPHA_CODE_MAX) ||
            write_value[8+:ALPHA_W] > ALPHA_W'(ALPHA_CODE_MAX);
      end
      2'(CLASS_REG_MIN): begin
        write_class_cfg.min_cells = CELL_COUNT_W'(write_value);
        write_bad_field = write_value[FIELD_W-1:0] > FIELD_W'(NUM_CELLS);
      end
      2'(CLASS_REG_RESERVE): begin
        write_class_cfg.reserve_cells = CELL_COUNT_W'(write_value);
        write_bad_field = write_value[FIELD_W-1:0] > FIELD_W'(NUM_CELLS);
      end
      2'(CLASS_REG_HEADROOM): begin
        write_class_cfg.headroom_cells = CELL_COUNT_W'(write_value);
        write_bad_field = write_value[FIELD_W-1:0] > FIELD_W'(NUM_CELLS);
      end
    endcase
  end

  assign write_bad_reserve = write_class_cfg.lossless &&
      {1'b0, write_class_cfg.reserve_cells} <
      (CELL_COUNT_W + 1)'(MAX_PACKET_CELLS) + {1'b0, config_q.xon_offset};

  // An xon offset write needs every lossless reserve at least 72 + X
  always_comb begin
    write_lossless_check = 1'b0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (config_q.class_cfg[class_index].lossless &&
          {1'b0, config_q.class_cfg[class_index].reserve_cells} <
          (CELL_COUNT_W + 1)'(MAX_PACKET_CELLS) + {1'b0, CELL_COUNT_W'(write_value)}) begin
        write_lossless_check = 1'b1;
      end
    end
  end

  // Write handling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q <= WRITE_IDLE;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
      config_q.class_cfg <= {NUM_CLASSES{class_cfg_t
'{
          lossless: 1'b0,
          strict: 1'b0,
          egress_alpha: ALPHA_W'(ALPHA_CODE_ONE),
          ingress_alpha: ALPHA_W'(ALPHA_CODE_ONE),
          min_cells: CELL_COUNT_W'(8),
          reserve_cells: '0,
          headroom_cells: '0
      }
      }};
      config_q.quantum <= {NUM_PORTS * NUM_CLASSES{QUANTUM_W'(2048)}};
      config_q.xon_offset <= CELL_COUNT_W'(16);
      config_q.mtu <= PKT_LEN_W'(MAX_PACKET_BYTES);
      config_q.ingress_enable <= '1;
      config_q.egress_enable <= '1;
      irq_mask_q <= '0;
      settle_q <= '0;
      check_q <= 1'b0;
      check_class_q <= '0;
      check_new_q <= '0;
    end else begin
      case (write_state_q)
        WRITE_IDLE: begin
          if (write_go) begin
            write_state_q <= WRITE_MERGE;
          end
        end
        WRITE_MERGE: begin
          begin
            write_state_q <= WRITE_RESPONSE;
            bvalid_q <= 1'b1;
            bresp_q <= RESP_OKAY;
            if (write_is_class) begin
              if (write_bad_field || write_bad_reserve) begin
                bresp_q <= RESP_SLVERR;
              end else begin
                write_state_q <= WRITE_CHECK;
                bvalid_q <= 1'b0;
                check_q <= 1'b1;
                check_class_q <= write_class;
                check_new_q <= write_class_cfg;
              end
            end else if (write_is_quantum) begin
              config_q.quantum[aw_word_q[3+:PORT_W]][aw_word_q[2:0]] <= write_value[QUANTUM_W-1:0];
            end else begin
              case (aw_word_q)
                REG_CONTROL: begin
                  config_q.ingress_enable <= write_value[NUM_PORTS-1:0];
                  config_q.egress_enable  <= write_value[8+:NUM_PORTS];
                end
                REG_MTU: begin
                  if (write_value[13:0] == '0 || write_value[13:0] > 14'(MAX_PACKET_BYTES)) begin
                    bresp_q <= RESP_SLVERR;
                  end else begin
                    config_q.mtu <= PKT_LEN_W'(write_value[13:0]);
                  end
                end
                REG_XON_OFFSET: begin
                  if (write_value[FIELD_W-1:0] > FIELD_W'(NUM_CELLS) || write_lossless_check) begin
                    bresp_q <= RESP_SLVERR;
                  end else begin
                    config_q.xon_offset <= CELL_COUNT_W'(write_value);
                    write_state_q <= WRITE_SETTLE;
                    bvalid_q <= 1'b0;
                    settle_q <= SETTLE_W'(SETTLE_CLOCKS);
                  end
                end
                REG_ERROR: ;
                REG_IRQ_MASK: irq_mask_q <= write_value[NUM_ERRORS-1:0];
                default: bresp_q <= RESP_SLVERR;
              endcase
            end
          end
        end
        WRITE_CHECK: begin
          if (adm_csr_check_done) begin
            check_q <= 1'b0;
            if (adm_csr_check_fits) begin
              config_q.class_cfg[check_class_q] <= check_new_q;
              write_state_q <= WRITE_SETTLE;
              settle_q <= SETTLE_W'(SETTLE_CLOCKS);
            end else begin
              write_state_q <= WRITE_RESPONSE;
              bvalid_q <= 1'b1;
              bresp_q <= RESP_SLVERR;
            end
          end
        end
        WRITE_SETTLE: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == SETTLE_W'(1)) begin
            write_state_q <= WRITE_RESPONSE;
            bvalid_q <= 1'b1;
            bresp_q <= RESP_OKAY;
          end
        end
        default: begin
          if (s_axil_bready) begin
            bvalid_q <= 1'b0;
            write_state_q <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign cfg = config_q;

  // Clear pulses of a CONTROL write
  assign counter_clear = write_apply && aw_word_q == REG_CONTROL && write_value[16];
  assign peak_clear = write_apply && aw_word_q == REG_CONTROL && write_value[17];
  assign csr_adm_peak_clear = peak_clear;

  // Class write check
  assign csr_adm_check = check_q;
  assign csr_adm_check_class = check_class_q;
  assign csr_adm_check_cfg = check_new_q;

  // Read channel
  // No read address is taken while a write merges or is checked, so the
  // checked pass of brl_tm_admit's sweep has no read holds.
  assign s_axil_arready = axil_run_q && read_state_q == READ_IDLE && write_state_q != WRITE_CHECK &&
      write_state_q != WRITE_MERGE && !write_go;
  assign read_is_occ = ar_word_q >= REG_OCC_BASE && ar_word_q < REG_OCC_BASE + WORD_W'(OCC_WORDS);
  assign read_occ_issue = read_state_q == READ_ISSUE && read_is_occ;

  assign csr_adm_occ_read = read_occ_issue;
  assign csr_adm_occ_addr = OCC_ADDR_W'(ar_word_q - REG_OCC_BASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= READ_IDLE;
    end else begin
      case (read_state_q)
        READ_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            read_state_q <= READ_ISSUE;
          end
        end
        READ_ISSUE:   read_state_q <= READ_CAPTURE;
        READ_CAPTURE: read_state_q <= READ_RESPONSE;
        default: begin
          if (s_axil_rready) begin
            read_state_q <= READ_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_word_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
    if (read_state_q == READ_CAPTURE) begin
      rdata_q <= read_value;
    end
  end

  assign s_axil_rvalid = read_state_q == READ_RESPONSE;
  assign s_axil_rdata  = rdata_q;
  assign s_axil_rresp  = RESP_OKAY;

  // Configuration and status words
  function automatic logic [AXIL_DATA_W-1:0] config_word(input logic [WORD_W-1:0] word);
    logic       [AXIL_DATA_W-1:0] value;
    class_cfg_t                   class_config;
    value = '0;
    class_config = config_q.class_cfg[word[2+:CLASS_W]];
    if (word[WORD_W-1:5] == REG_CLASS_BASE[WORD_W-1:5]) begin
      case (word[1:0])
        2'(CLASS_REG_MODE):
        value = AXIL_DATA_W'({
          class_config.ingress_alpha,
          class_config.egress_alpha,
          2'b00,
          class_config.strict,
          class_config.lossless
        });
        2'(CLASS_REG_MIN): value = AXIL_DATA_W'(class_config.min_cells);
        2'(CLASS_REG_RESERVE): value = AXIL_DATA_W'(class_config.reserve_cells);
        2'(CLASS_REG_HEADROOM): value = AXIL_DATA_W'(class_config.headroom_cells);
        default: value = '0;
      endcase
    end else if (word[WORD_W-1:5] == REG_QUANTUM_BASE[WORD_W-1:5]) begin
      value = AXIL_DATA_W'(config_q.quantum[word[3+:PORT_W]][word[2:0]]);
    end else begin
      case (word)
        REG_CONTROL:
        value = AXIL_DATA_W'({
          config_q.egress_enable, {8 - NUM_PORTS{1'b0}}, config_q.ingress_enable
        });
        REG_MTU: value = AXIL_DATA_W'(config_q.mtu);
        REG_XON_OFFSET: value = AXIL_DATA_W'(config_q.xon_offset);
        REG_IRQ_MASK: value = AXIL_DATA_W'(irq_mask_q);
        default: value = '0;
      endcase
    end
    return value;
  endfunction

  // Read data
  always_comb begin
    read_config = config_word(config_select);
    read_value  = '0;
    case (ar_word_q)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_BUILD: read_value = {7'd0, LARGE_BUILD, 8'(MAX_PACKET_CELLS), 16'(NUM_CELLS)};
      REG_STATUS: read_value = AXIL_DATA_W'(buf_init_done);
      REG_ERROR: read_value = AXIL_DATA_W'(error_q);
      REG_XOFF: read_value = xoff_q;
      default: begin
        read_value = read_config;
        if (ar_word_q[WORD_W-1:5] == REG_QUEUE_PACKETS[WORD_W-1:5]) begin
          read_value = enq_soft_stale_q ? '0 : enq_soft_read[COUNTER_W-1:0];
        end else if (ar_word_q[WORD_W-1:5] == REG_QUEUE_BYTES[WORD_W-1:5]) begin
          read_value = enq_soft_stale_q ? '0 : enq_soft_read[2*COUNTER_W-1:COUNTER_W];
        end else if (ar_word_q[WORD_W-1:5] == REG_QUEUE_DROPS[WORD_W-1:5] ||
                     ar_word_q[WORD_W-1:5] == REG_PAIR_LOSSLESS[WORD_W-1:5]) begin
          read_value = admit_drop_soft_stale_q ? '0 : admit_drop_soft_read;
        end else if (ar_word_q[WORD_W-1:5] == REG_PAIR_XOFF[WORD_W-1:5]) begin
          read_value = xoff_soft_stale_q ? '0 : xoff_soft_read;
        end else if (ar_word_q >= REG_DROPS &&
                     ar_word_q < REG_DROPS + WORD_W'(NUM_DROP_REASONS)) begin
          read_value = xoff_soft_stale_q ? '0 : xoff_soft_read;
        end else if (read_is_occ) begin
          read_value = adm_csr_occ_data;
        end
      end
    endcase
  end

  // Sticky errors and interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      automatic logic [NUM_ERRORS-1:0] set = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ing_csr_drop_valid[port] && ing_csr_drop[port].reason == DROP_LOSSLESS) begin
          set[ERROR_LOSSLESS] = 1'b1;
        end
      end
      set[ERROR_REFUSED]   = refused_now;
      set[ERROR_SATURATED] = counter_saturated;
      error_q <= (error_q & ~(write_apply && aw_word_q == REG_ERROR ?
          write_value[NUM_ERRORS-1:0] : '0)) | set;
      irq_q <= |(error_q & irq_mask_q);
    end
  end

  assign irq = irq_q;

  // A refused write is answered SLVERR in the clock after this pulse
  assign refused_now = (write_apply && ((write_is_class && (write_bad_field || write_bad_reserve)) ||
                                     (aw_word_q == REG_MTU &&
                                      (write_value[13:0] == '0 ||
                                       write_value[13:0] > 14'(MAX_PACKET_BYTES))) ||
                                     (aw_word_q == REG_XON_OFFSET &&
                                      (write_value[FIELD_W-1:0] > FIELD_W'(NUM_CELLS) ||
                                       write_lossless_check)))) ||
      (write_state_q == WRITE_CHECK && adm_csr_check_done && !adm_csr_check_fits);

  // Statistics counters
  brl_tm_csr_stats #(
      .COUNTER_W(COUNTER_W)
  ) u_stats (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .xoff                   (xoff),
      .ing_csr_drop_valid     (ing_csr_drop_valid),
      .ing_csr_drop           (ing_csr_drop),
      .que_csr_enq_valid      (que_csr_enq_valid),
      .que_csr_enq_desc       (que_csr_enq_desc),
      .counter_clear          (counter_clear),
      .read_issue             (read_state_q == READ_ISSUE),
      .read_index             (ar_word_q[QUEUE_W-1:0]),
      .read_pair_xoff         (ar_word_q[WORD_W-1:5] == REG_PAIR_XOFF[WORD_W-1:5]),
      .read_pair_lossless     (ar_word_q[WORD_W-1:5] == REG_PAIR_LOSSLESS[WORD_W-1:5]),
      .xoff_q                 (xoff_q),
      .enq_soft_read          (enq_soft_read),
      .enq_soft_stale_q       (enq_soft_stale_q),
      .admit_drop_soft_read   (admit_drop_soft_read),
      .admit_drop_soft_stale_q(admit_drop_soft_stale_q),
      .xoff_soft_read         (xoff_soft_read),
      .xoff_soft_stale_q      (xoff_soft_stale_q),
      .counter_saturated      (counter_saturated)
  );

endmodule
