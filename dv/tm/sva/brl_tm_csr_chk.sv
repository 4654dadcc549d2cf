// Assertions for brl_tm_csr
module brl_tm_csr_chk
  import brl_tm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input cfg_t                     cfg,

    input logic                  csr_adm_occ_read,
    input logic                  csr_adm_check,
    input logic                  adm_csr_check_done,
    input logic                  adm_csr_check_fits,
    input logic  [          2:0] write_state_q,
    input logic  [          1:0] read_state_q,
    input logic                  write_go,
    input logic  [NUM_PORTS-1:0] ing_csr_drop_valid,
    input drop_t [NUM_PORTS-1:0] ing_csr_drop
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Transactions in flight, counted from the ports
  logic aw_taken_q;
  logic w_taken_q;
  logic read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken_q  <= 1'b0;
      w_taken_q   <= 1'b0;
      read_open_q <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        aw_taken_q <= 1'b0;
        w_taken_q  <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_taken_q <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_taken_q <= 1'b1;
      end
      if (s_axil_arvalid && s_axil_arready) read_open_q <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) read_open_q <= 1'b0;
    end
  end

  // AXI4-Lite handshakes, manager side
  csr_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  csr_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  csr_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // AXI4-Lite handshakes, subordinate side
  csr_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  csr_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  csr_b_after_write :
  assert property (s_axil_bvalid |-> aw_taken_q && w_taken_q);
  csr_one_write :
  assert property (aw_taken_q |-> !s_axil_awready);
  csr_r_after_read :
  assert property (s_axil_rvalid |-> read_open_q);
  csr_one_read :
  assert property (read_open_q |-> !s_axil_arready);
  csr_bresp_legal :
  assert property (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});
  csr_rresp_okay :
  assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // Write response bound
  // A class or xon offset write is answered at most 150 clocks after both its
  // address and data have been taken, and every other write sooner.
  localparam int WRITE_BOUND = 150;
  localparam logic [2:0] WRITE_CHECK = 3'd2;

  int write_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait_q <= 0;
    end else if (aw_taken_q && w_taken_q && !s_axil_bvalid) begin
      write_wait_q <= write_wait_q + 1;
    end else begin
      write_wait_q <= 0;
    end
  end

  csr_write_bound :
  assert property (write_wait_q <= WRITE_BOUND);

  // Class write check
  csr_check_in_state :
  assert property (csr_adm_check == (write_state_q == WRITE_CHECK));
  csr_check_no_read :
  assert property (csr_adm_check |-> !csr_adm_occ_read);

  // The configuration keeps every rule that a write is checked against
  int unsigned reserved;
  always_comb begin
    reserved = 0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (cfg.class_cfg[class_index].lossless) begin
        reserved += NUM_PORTS * (32'(cfg.class_cfg[class_index].reserve_cells) +
                                 32'(cfg.class_cfg[class_index].headroom_cells));
      end else begin
        reserved += NUM_PORTS * 32'(cfg.class_cfg[class_index].min_cells);
      end
    end
  end

  csr_reserves_within_buffer :
  assert property (reserved <= NUM_CELLS);
  csr_mtu_legal :
  assert property (cfg.mtu >= PKT_LEN_W'(1) && cfg.mtu <= PKT_LEN_W'(MAX_PACKET_BYTES));
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    csr_alpha_legal :
    assert property (cfg.class_cfg[class_index].egress_alpha <= ALPHA_W'(ALPHA_CODE_MAX) &&
        cfg.class_cfg[class_index].ingress_alpha <= ALPHA_W'(ALPHA_CODE_MAX));
    csr_reserve_floor :
    assert property (cfg.class_cfg[class_index].lossless |->
        32'(cfg.class_cfg[class_index].reserve_cells) >= MAX_PACKET_CELLS + 32'(cfg.xon_offset));
  end

  // Coverage
  cov_csr_slverr :
  cover property (s_axil_bvalid && s_axil_bresp == 2'b10);
  cov_csr_occ_read :
  cover property (csr_adm_occ_read);
  cov_csr_check_refused :
  cover property (adm_csr_check_done && !adm_csr_check_fits);
  cov_csr_read_during_write :
  cover property (read_state_q != 2'd0 && write_go);

endmodule

bind brl_tm_csr brl_tm_csr_chk u_brl_tm_csr_chk (.*);
