// Command and completion port driver
// Task arguments are int for the user's call style and are cut to field width, which is intended
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module brl_tb_cmd_bfm
  import brl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic         cmd_tvalid,
    input  logic         cmd_tready,
    output logic [127:0] cmd_tdata,
    output logic         cmd_tlast,

    input  logic cpl_tvalid,
    output logic cpl_tready
);

  int gap_max;
  int cpl_ready_percent;
  bit [15:0] next_tag;

  initial begin
    cmd_tvalid = 1'b0;
    cmd_tdata = '0;
    cmd_tlast = 1'b0;
    cpl_tready = 1'b0;
    gap_max = 3;
    cpl_ready_percent = 70;
    next_tag = 16'h1000;
  end

  // Completion backpressure
  always @(posedge clk) cpl_tready <= ($urandom_range(99) < cpl_ready_percent);

  function automatic bit [15:0] take_tag();
    next_tag++;
    return next_tag;
  endfunction

  // Inputs change a little after the clock edge, with blocking assignments. The simulator
  // can drop the later of two nonblocking writes made across task calls in one time step.
  localparam realtime DRIVE_SKEW = 0.1ns;

  task automatic idle_gap();
    int gap;
    gap = (gap_max > 0) ? $urandom_range(gap_max) : 0;
    cmd_tvalid = 1'b0;
    repeat (gap) begin
      @(posedge clk);
      #(DRIVE_SKEW);
    end
  endtask

  // Sends beats with cmd_tlast on the final one
  task automatic send_raw(input bit [127:0] beats[$], input bit last_on_final = 1'b1);
    #(DRIVE_SKEW);
    foreach (beats[i]) begin
      if (i != 0 && gap_max > 1 && $urandom_range(3) == 0) idle_gap();
      cmd_tvalid = 1'b1;
      cmd_tdata  = beats[i];
      cmd_tlast  = last_on_final && (i == beats.size() - 1);
      do @(posedge clk); while (!cmd_tready && rst_n);
      #(DRIVE_SKEW);
      if (!rst_n) break;
    end
    cmd_tvalid = 1'b0;
    cmd_tlast  = 1'b0;
    cmd_tdata  = {4{$urandom()}};
  endtask

  task automatic send(input bit [127:0] beats[$]);
    #(DRIVE_SKEW);
    idle_gap();
    send_raw(beats);
  endtask

  // User-level commands
  task automatic route_add(input bit [11:0] vrf, input bit [127:0] pfx, input int len,
                           input bit [19:0] nh, input bit fam = V4, input int tag = -1);
    bit [127:0] beats[$];
    build_route(beats, OP_ROUTE_ADD, (tag < 0) ? take_tag() : 16'(tag), vrf, fam, 8'(len), pfx, nh);
    send(beats);
  endtask

  task automatic route_del(input bit [11:0] vrf, input bit [127:0] pfx, input int len,
                           input bit fam = V4, input int tag = -1);
    bit [127:0] beats[$];
    build_route(beats, OP_ROUTE_DEL, (tag < 0) ? take_tag() : 16'(tag), vrf, fam, 8'(len), pfx, '0);
    send(beats);
  endtask

  task automatic acl_stage(input int tuple, input acl_key_t key, input acl_mask_t mask,
                           input bit [15:0] prio, input bit [15:0] rule, input bit [3:0] action,
                           input int tag = -1);
    bit [127:0] beats[$];
    build_acl(beats, OP_ACL_ADD, (tag < 0) ? take_tag() : 16'(tag), 4'(tuple), key, mask, prio,
              rule, action);
    send(beats);
  endtask

  task automatic acl_stage_del(input int tuple, input acl_key_t key, input acl_mask_t mask,
                               input int tag = -1);
    bit [127:0] beats[$];
    build_acl(beats, OP_ACL_DEL, (tag < 0) ? take_tag() : 16'(tag), 4'(tuple), key, mask, '0, '0,
              '0);
    send(beats);
  endtask

  task automatic acl_commit(input int tag = -1);
    bit [127:0] beat0;
    beat0 = '0;
    beat0[7:0] = OP_ACL_COMMIT;
    beat0[23:8] = (tag < 0) ? take_tag() : 16'(tag);
    send({beat0});
  endtask

endmodule
