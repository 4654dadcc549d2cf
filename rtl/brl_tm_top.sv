// Barite-TM top level. Four ingress ports write admitted packets into a shared
// cell buffer, brl_tm_queue keeps one packet list per egress port and class,
// and a scheduler and a transmitter per egress port send them on. brl_tm_admit
// decides each packet's pool and drives PFC, and brl_tm_csr holds the
// configuration and counters behind AXI4-Lite.
module brl_tm_top
  import brl_tm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress AXI4-Stream
    input  logic [NUM_PORTS-1:0][    DATA_W-1:0] in_tdata,
    input  logic [NUM_PORTS-1:0][    KEEP_W-1:0] in_tkeep,
    input  logic [NUM_PORTS-1:0]                 in_tlast,
    input  logic [NUM_PORTS-1:0][IN_TUSER_W-1:0] in_tuser,
    input  logic [NUM_PORTS-1:0]                 in_tvalid,
    output logic [NUM_PORTS-1:0]                 in_tready,

    // Egress AXI4-Stream
    output logic [NUM_PORTS-1:0][     DATA_W-1:0] out_tdata,
    output logic [NUM_PORTS-1:0][     KEEP_W-1:0] out_tkeep,
    output logic [NUM_PORTS-1:0]                  out_tlast,
    output logic [NUM_PORTS-1:0][OUT_TUSER_W-1:0] out_tuser,
    output logic [NUM_PORTS-1:0]                  out_tvalid,
    input  logic [NUM_PORTS-1:0]                  out_tready,

    // PFC
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause,

    // AXI4-Lite
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    output logic irq
);

  logic                                          rst_sync_n;
  cfg_t                                          cfg;
  logic                                          buf_init_done;

  // Admission
  logic        [ NUM_PORTS-1:0]                  ing_adm_req_valid;
  admit_req_t  [ NUM_PORTS-1:0]                  ing_adm_req;
  logic        [ NUM_PORTS-1:0]                  adm_ing_req_ready;
  logic        [ NUM_PORTS-1:0]                  adm_ing_resp_valid;
  admit_resp_t [ NUM_PORTS-1:0]                  adm_ing_resp;

  // Releases
  logic        [ NUM_PORTS-1:0]                  ing_adm_rel_valid;
  release_t    [ NUM_PORTS-1:0]                  ing_adm_rel;
  logic        [ NUM_PORTS-1:0]                  adm_ing_rel_ready;
  logic        [ NUM_PORTS-1:0]                  egr_adm_rel_valid;
  release_t    [ NUM_PORTS-1:0]                  egr_adm_rel;
  logic        [ NUM_PORTS-1:0]                  adm_egr_rel_ready;

  // Cell writes and replays
  logic        [ NUM_PORTS-1:0]                  ing_buf_wr_valid;
  cell_write_t [ NUM_PORTS-1:0]                  ing_buf_wr;
  logic        [ NUM_PORTS-1:0]                  buf_ing_wr_grant;
  cell_ptr_t   [ NUM_PORTS-1:0]                  buf_ing_wr_ptr;
  logic        [ NUM_PORTS-1:0][     DATA_W-1:0] ing_buf_wr_data;
  logic        [ NUM_PORTS-1:0]                  ing_buf_free_valid;
  cell_ptr_t   [ NUM_PORTS-1:0]                  ing_buf_free_ptr;
  logic        [ NUM_PORTS-1:0]                  buf_ing_free_ready;

  // Cell reads
  logic        [ NUM_PORTS-1:0]                  egr_buf_rd_valid;
  cell_read_t  [ NUM_PORTS-1:0]                  egr_buf_rd;
  logic        [ NUM_PORTS-1:0]                  buf_egr_rd_grant;
  cell_ptr_t   [ NUM_PORTS-1:0]                  buf_egr_rd_link;
  logic        [ NUM_PORTS-1:0]                  buf_egr_rd_data_valid;
  logic        [ NUM_PORTS-1:0][     DATA_W-1:0] buf_egr_rd_data;

  // Enqueue and dequeue
  logic        [ NUM_PORTS-1:0]                  ing_que_enq_valid;
  desc_t       [ NUM_PORTS-1:0]                  ing_que_enq_desc;
  logic        [ NUM_PORTS-1:0]                  que_ing_enq_ready;
  logic        [ NUM_PORTS-1:0]                  sch_que_deq_valid;
  logic        [ NUM_PORTS-1:0][    CLASS_W-1:0] sch_que_deq_class;
  logic        [ NUM_PORTS-1:0]                  que_sch_deq_ready;
  logic        [ NUM_PORTS-1:0]                  que_port_desc_valid;
  desc_t       [ NUM_PORTS-1:0]                  que_port_desc;
  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0] que_sch_avail;
  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0] que_sch_head_one_beat;
  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0] que_sch_second_one_beat;
  logic        [ NUM_PORTS-1:0][   FLIGHT_W-1:0] sch_egr_flight_beats;
  logic        [ NUM_PORTS-1:0]                  egr_sch_pick_ok;

  // Counter events and status
  logic        [ NUM_PORTS-1:0]                  ing_csr_drop_valid;
  drop_t       [ NUM_PORTS-1:0]                  ing_csr_drop;
  logic                                          que_csr_enq_valid;
  desc_t                                         que_csr_enq_desc;
  logic                                          csr_adm_occ_read;
  logic        [OCC_ADDR_W-1:0]                  csr_adm_occ_addr;
  logic        [OCC_DATA_W-1:0]                  adm_csr_occ_data;
  logic                                          csr_adm_peak_clear;
  logic                                          csr_adm_check;
  logic        [   CLASS_W-1:0]                  csr_adm_check_class;
  class_cfg_t                                    csr_adm_check_cfg;
  logic                                          adm_csr_check_done;
  logic                                          adm_csr_check_fits;

  brl_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Ingress ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    brl_tm_ingress #(
        .INGRESS_PORT(port)
    ) u_ingress (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .cfg               (cfg),
        .buf_init_done     (buf_init_done),
        .in_tdata          (in_tdata[port]),
        .in_tkeep          (in_tkeep[port]),
        .in_tlast          (in_tlast[port]),
        .in_tuser          (in_tuser[port]),
        .in_tvalid         (in_tvalid[port]),
        .in_tready         (in_tready[port]),
        .ing_adm_req_valid (ing_adm_req_valid[port]),
        .ing_adm_req       (ing_adm_req[port]),
        .adm_ing_req_ready (adm_ing_req_ready[port]),
        .adm_ing_resp_valid(adm_ing_resp_valid[port]),
        .adm_ing_resp      (adm_ing_resp[port]),
        .ing_buf_wr_valid  (ing_buf_wr_valid[port]),
        .ing_buf_wr        (ing_buf_wr[port]),
        .buf_ing_wr_grant  (buf_ing_wr_grant[port]),
        .buf_ing_wr_ptr    (buf_ing_wr_ptr[port]),
        .ing_buf_wr_data   (ing_buf_wr_data[port]),
        .ing_buf_free_valid(ing_buf_free_valid[port]),
        .ing_buf_free_ptr  (ing_buf_free_ptr[port]),
        .buf_ing_free_ready(buf_ing_free_ready[port]),
        .ing_que_enq_valid (ing_que_enq_valid[port]),
        .ing_que_enq_desc  (ing_que_enq_desc[port]),
        .que_ing_enq_ready (que_ing_enq_ready[port]),
        .ing_adm_rel_valid (ing_adm_rel_valid[port]),
        .ing_adm_rel       (ing_adm_rel[port]),
        .adm_ing_rel_ready (adm_ing_rel_ready[port]),
        .ing_csr_drop_valid(ing_csr_drop_valid[port]),
        .ing_csr_drop      (ing_csr_drop[port])
    );
  end

  // Admission and PFC
  brl_tm_admit u_admit (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .cfg                (cfg),
      .ing_adm_req_valid  (ing_adm_req_valid),
      .ing_adm_req        (ing_adm_req),
      .adm_ing_req_ready  (adm_ing_req_ready),
      .adm_ing_resp_valid (adm_ing_resp_valid),
      .adm_ing_resp       (adm_ing_resp),
      .ing_adm_rel_valid  (ing_adm_rel_valid),
      .ing_adm_rel        (ing_adm_rel),
      .adm_ing_rel_ready  (adm_ing_rel_ready),
      .egr_adm_rel_valid  (egr_adm_rel_valid),
      .egr_adm_rel        (egr_adm_rel),
      .adm_egr_rel_ready  (adm_egr_rel_ready),
      .xoff               (xoff),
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

  // Shared buffer
  brl_tm_buf u_buf (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .buf_init_done        (buf_init_done),
      .ing_buf_wr_valid     (ing_buf_wr_valid),
      .ing_buf_wr           (ing_buf_wr),
      .buf_ing_wr_grant     (buf_ing_wr_grant),
      .buf_ing_wr_ptr       (buf_ing_wr_ptr),
      .ing_buf_wr_data      (ing_buf_wr_data),
      .ing_buf_free_valid   (ing_buf_free_valid),
      .ing_buf_free_ptr     (ing_buf_free_ptr),
      .buf_ing_free_ready   (buf_ing_free_ready),
      .egr_buf_rd_valid     (egr_buf_rd_valid),
      .egr_buf_rd           (egr_buf_rd),
      .buf_egr_rd_grant     (buf_egr_rd_grant),
      .buf_egr_rd_link      (buf_egr_rd_link),
      .buf_egr_rd_data_valid(buf_egr_rd_data_valid),
      .buf_egr_rd_data      (buf_egr_rd_data)
  );

  // Packet lists
  brl_tm_queue u_queue (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ing_que_enq_valid      (ing_que_enq_valid),
      .ing_que_enq_desc       (ing_que_enq_desc),
      .que_ing_enq_ready      (que_ing_enq_ready),
      .sch_que_deq_valid      (sch_que_deq_valid),
      .sch_que_deq_class      (sch_que_deq_class),
      .que_sch_deq_ready      (que_sch_deq_ready),
      .que_port_desc_valid    (que_port_desc_valid),
      .que_port_desc          (que_port_desc),
      .que_sch_avail          (que_sch_avail),
      .que_sch_head_one_beat  (que_sch_head_one_beat),
      .que_sch_second_one_beat(que_sch_second_one_beat),
      .que_csr_enq_valid      (que_csr_enq_valid),
      .que_csr_enq_desc       (que_csr_enq_desc)
  );

  // Egress ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    brl_tm_sched #(
        .EGRESS_PORT(port)
    ) u_sched (
        .clk                    (clk),
        .rst_n                  (rst_sync_n),
        .cfg                    (cfg),
        .pause                  (pause[port]),
        .que_sch_avail          (que_sch_avail[port]),
        .que_sch_head_one_beat  (que_sch_head_one_beat[port]),
        .que_sch_second_one_beat(que_sch_second_one_beat[port]),
        .egr_sch_pick_ok        (egr_sch_pick_ok[port]),
        .sch_egr_flight_beats   (sch_egr_flight_beats[port]),
        .sch_que_deq_valid      (sch_que_deq_valid[port]),
        .sch_que_deq_class      (sch_que_deq_class[port]),
        .que_sch_deq_ready      (que_sch_deq_ready[port]),
        .que_port_desc_valid    (que_port_desc_valid[port]),
        .que_port_desc          (que_port_desc[port])
    );

    brl_tm_egress #(
        .EGRESS_PORT(port)
    ) u_egress (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .que_port_desc_valid  (que_port_desc_valid[port]),
        .que_port_desc        (que_port_desc[port]),
        .sch_egr_flight_beats (sch_egr_flight_beats[port]),
        .egr_sch_pick_ok      (egr_sch_pick_ok[port]),
        .egr_buf_rd_valid     (egr_buf_rd_valid[port]),
        .egr_buf_rd           (egr_buf_rd[port]),
        .buf_egr_rd_grant     (buf_egr_rd_grant[port]),
        .buf_egr_rd_link      (buf_egr_rd_link[port]),
        .buf_egr_rd_data_valid(buf_egr_rd_data_valid[port]),
        .buf_egr_rd_data      (buf_egr_rd_data[port]),
        .egr_adm_rel_valid    (egr_adm_rel_valid[port]),
        .egr_adm_rel          (egr_adm_rel[port]),
        .adm_egr_rel_ready    (adm_egr_rel_ready[port]),
        .out_tdata            (out_tdata[port]),
        .out_tkeep            (out_tkeep[port]),
        .out_tlast            (out_tlast[port]),
        .out_tuser            (out_tuser[port]),
        .out_tvalid           (out_tvalid[port]),
        .out_tready           (out_tready[port])
    );
  end

  // Registers, counters and interrupt
  brl_tm_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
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
      .xoff               (xoff),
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

endmodule
