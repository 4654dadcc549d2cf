// Egress AXI4-Stream monitor with random tready
// It checks the stream rules, the pause bound of each class and the payload
// of every packet against the reference model.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module brl_tm_tb_egress #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [255:0] tdata,
    input  logic [ 31:0] tkeep,
    input  logic         tlast,
    input  logic [  4:0] tuser,
    input  logic         tvalid,
    output logic         tready,
    input  logic [  7:0] pause
);
  import brl_tm_ref_pkg::*;
  import brl_tm_tb_pkg::*;

  bit [255:0] beats[$];
  bit in_packet;
  bit first_offered;
  int bytes;
  logic [4:0] packet_user;
  longint first_cycle;
  bit offered_waiting;
  logic [255:0] offered_data;
  logic [4:0] offered_user;
  logic offered_last;
  logic [7:0] pause_before;
  int pause_clocks[CLASSES];

  initial begin
    tready = 1'b0;
    in_packet = 1'b0;
    first_offered = 1'b0;
    offered_waiting = 1'b0;
    pause_before = '0;
    for (int c = 0; c < CLASSES; c++) pause_clocks[c] = 0;
  end

  function automatic bit contiguous(logic [31:0] keep);
    return keep != '0 && ((keep + 32'd1) & keep) == '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      beats.delete();
      in_packet = 1'b0;
      first_offered = 1'b0;
      offered_waiting = 1'b0;
      pause_before = '0;
      tready <= 1'b0;
    end else begin
      // Pause clocks, counted only while tready is high, and the first clock
      // of each release
      for (int c = 0; c < CLASSES; c++) begin
        if (!pause[c] && pause_before[c]) pause_fall_cycle[PORT][c] = cycle;
        if (!pause[c]) pause_clocks[c] = 0;
        else if (pause_before[c] && tready) pause_clocks[c]++;
      end
      pause_before = pause;

      // A beat offered and not taken stays as it was
      if (offered_waiting && (!tvalid || tdata != offered_data || tuser != offered_user ||
                              tlast != offered_last))
        fail($sformatf("egress %0d: a beat offered without tready changed or was withdrawn", PORT));
      offered_waiting = tvalid && !tready;
      offered_data = tdata;
      offered_user = tuser;
      offered_last = tlast;

      if (in_packet && !tvalid && tready) out_bubbles[PORT]++;

      // A packet starts in the clock in which its first beat is offered
      if (tvalid && !in_packet && !first_offered) begin
        first_offered = 1'b1;
        if (pause[tuser[2:0]]) begin
          if (pause_clocks[tuser[2:0]] > pause_start_worst[PORT])
            pause_start_worst[PORT] = pause_clocks[tuser[2:0]];
          if (pause_clocks[tuser[2:0]] > PAUSE_LIMIT)
            fail($sformatf(
                 "egress %0d: class %0d started %0d clocks after its pause rose, above %0d",
                 PORT, tuser[2:0], pause_clocks[tuser[2:0]], PAUSE_LIMIT));
        end
      end

      if (tvalid && tready) begin
        out_beats[PORT]++;
        if (out_first_cycle[PORT] < 0) out_first_cycle[PORT] = cycle;
        out_last_cycle[PORT] = cycle;
        if (!in_packet) begin
          in_packet = 1'b1;
          packet_user = tuser;
          first_cycle = cycle;
          bytes = 0;
          beats.delete();
          out_starts[PORT]++;
          out_start_cycle[PORT] = cycle;
          out_start_class[PORT] = tuser[2:0];
          first_offered = 1'b0;
        end else if (tuser != packet_user)
          fail($sformatf("egress %0d: tuser changed inside a packet, 0x%0h then 0x%0h", PORT,
                         packet_user, tuser));
        if (!tlast && tkeep != '1)
          fail($sformatf("egress %0d: tkeep 0x%08h on a beat before the last", PORT, tkeep));
        if (tlast && !contiguous(tkeep))
          fail($sformatf("egress %0d: tkeep 0x%08h on a last beat is not contiguous from byte 0",
                         PORT, tkeep));
        beats.push_back(tdata);
        bytes += $countones(tkeep);
        if (beats.size() > LARGEST_BYTES / BEAT_BYTES + 1) begin
          fail($sformatf("egress %0d: packet runs past %0d beats", PORT, beats.size()));
          beats.delete();
        end
        if (tlast) begin
          delivered(PORT, packet_user[2:0], packet_user[4:3], beats, bytes, first_cycle, cycle);
          out_packets[PORT]++;
          in_packet = 1'b0;
        end
      end

      tready <= !ready_hold[PORT] &&
          (ready_percent[PORT] >= 100 || $urandom_range(99) < ready_percent[PORT]);
    end
  end

endmodule
