// Command and completion port driver
// Task arguments are int for the user's call style and are cut to field width, which is intended
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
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

  // Beat queue
  // Beats are taken at the rising edge and driven at the falling edge, as in the lookup driver.
  // Every beat draws its own idle gap before it goes out.
  typedef struct packed {
    bit [127:0] data;
    bit         last;
    bit         first;
  } beat_t;

  beat_t beats_pending[$];
  int packets_posted;
  int packets_sent;
  int packets_accepted;
  int seq_of_ticket[int];
  int idle_clocks;
  bit gap_drawn;
  bit taken;

  initial begin
    packets_posted = 0;
    packets_sent = 0;
    packets_accepted = 0;
    idle_clocks = 0;
    gap_drawn = 1'b0;
    taken = 1'b0;
  end

  // A reset drops the rest of the packet on the bus
  always @(posedge clk) begin
    if (cmd_tvalid && (cmd_tready || !rst_n)) begin
      beat_t beat;
      beat = beats_pending.pop_front();
      if (!rst_n) while (!beat.last && beats_pending.size() != 0) beat = beats_pending.pop_front();
      if (beat.last) begin
        packets_sent++;
        if (rst_n) begin
          packets_accepted++;
          seq_of_ticket[packets_sent] = packets_accepted;
        end else begin
          seq_of_ticket[packets_sent] = 0;
        end
      end
      gap_drawn = 1'b0;
      taken = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (!cmd_tvalid || taken) begin
      if (taken && (beats_pending.size() == 0 || beats_pending[0].first)) cmd_tdata <= {4{$urandom()}};
      taken = 1'b0;
      if (beats_pending.size() != 0 && !gap_drawn) begin
        gap_drawn = 1'b1;
        if (beats_pending[0].first) idle_clocks = (gap_max > 0) ? $urandom_range(gap_max) : 0;
        else if (gap_max > 1 && $urandom_range(3) == 0) idle_clocks = $urandom_range(gap_max);
        else idle_clocks = 0;
      end
      if (idle_clocks > 0 || beats_pending.size() == 0) begin
        if (idle_clocks > 0) idle_clocks--;
        cmd_tvalid <= 1'b0;
        cmd_tlast  <= 1'b0;
      end else begin
        cmd_tvalid <= 1'b1;
        cmd_tdata  <= beats_pending[0].data;
        cmd_tlast  <= beats_pending[0].last;
      end
    end
  end

  // Returns once the final beat has been accepted, with its sequence number, or dropped by a
  // reset, with 0. We number packets here because the scoreboard counts them at the same edge
  // and may run after the caller resumes. The testbench checks that both counts agree.
  task automatic send(input bit [127:0] beats[$], output int seq);
    int ticket;
    foreach (beats[i]) begin
      beat_t beat;
      beat.data  = beats[i];
      beat.first = (i == 0);
      beat.last  = (i == beats.size() - 1);
      beats_pending.push_back(beat);
    end
    packets_posted++;
    ticket = packets_posted;
    wait (packets_sent >= ticket);
    seq = seq_of_ticket[ticket];
    seq_of_ticket.delete(ticket);
  endtask

  // User-level commands
  task automatic route_add(input bit [11:0] vrf, input bit [127:0] pfx, input int len,
                           input bit [19:0] nh, output int seq, input bit fam = V4,
                           input int tag = -1);
    bit [127:0] beats[$];
    build_route(beats, OP_ROUTE_ADD, (tag < 0) ? take_tag() : 16'(tag), vrf, fam, 8'(len), pfx, nh);
    send(beats, seq);
  endtask

  task automatic route_del(input bit [11:0] vrf, input bit [127:0] pfx, input int len,
                           output int seq, input bit fam = V4, input int tag = -1);
    bit [127:0] beats[$];
    build_route(beats, OP_ROUTE_DEL, (tag < 0) ? take_tag() : 16'(tag), vrf, fam, 8'(len), pfx, '0);
    send(beats, seq);
  endtask

  task automatic acl_stage(input int tuple, input acl_key_t key, input acl_mask_t mask,
                           input bit [15:0] prio, input bit [15:0] rule, input bit [3:0] action,
                           output int seq, input int tag = -1);
    bit [127:0] beats[$];
    build_acl(beats, OP_ACL_ADD, (tag < 0) ? take_tag() : 16'(tag), 4'(tuple), key, mask, prio,
              rule, action);
    send(beats, seq);
  endtask

  task automatic acl_stage_del(input int tuple, input acl_key_t key, input acl_mask_t mask,
                               output int seq, input int tag = -1);
    bit [127:0] beats[$];
    build_acl(beats, OP_ACL_DEL, (tag < 0) ? take_tag() : 16'(tag), 4'(tuple), key, mask, '0, '0,
              '0);
    send(beats, seq);
  endtask

  task automatic acl_commit(output int seq, input int tag = -1);
    bit [127:0] beat0;
    beat0 = '0;
    beat0[7:0] = OP_ACL_COMMIT;
    beat0[23:8] = (tag < 0) ? take_tag() : 16'(tag);
    send({beat0}, seq);
  endtask

endmodule
