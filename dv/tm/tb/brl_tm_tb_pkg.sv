// Knobs and statistics of the Barite-TM bus-functional models
// Tests index the ports with variables, so the models keep their state here
// rather than in their instances.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package brl_tm_tb_pkg;
  import brl_tm_ref_pkg::*;

  // Register map
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_VERSION = 16'h0004;
  localparam bit [15:0] REG_BUILD = 16'h0008;
  localparam bit [15:0] REG_STATUS = 16'h0010;
  localparam bit [15:0] REG_CONTROL = 16'h0014;
  localparam bit [15:0] REG_MTU = 16'h0018;
  localparam bit [15:0] REG_XON_OFFSET = 16'h001C;
  localparam bit [15:0] REG_ERROR = 16'h0020;
  localparam bit [15:0] REG_IRQ_MASK = 16'h0024;
  localparam bit [15:0] REG_XOFF = 16'h0028;
  localparam bit [15:0] REG_CLASS_MODE = 16'h0100;
  localparam bit [15:0] REG_CLASS_MIN = 16'h0104;
  localparam bit [15:0] REG_CLASS_RESERVE = 16'h0108;
  localparam bit [15:0] REG_CLASS_HEADROOM = 16'h010C;
  localparam bit [15:0] REG_QUANTUM = 16'h0200;
  localparam bit [15:0] REG_QUEUE_PACKETS = 16'h1000;
  localparam bit [15:0] REG_QUEUE_BYTES = 16'h1080;
  localparam bit [15:0] REG_QUEUE_DROPS = 16'h1100;
  localparam bit [15:0] REG_PAIR_XOFF = 16'h1180;
  localparam bit [15:0] REG_PAIR_LOSSLESS_DROPS = 16'h1200;
  localparam bit [15:0] REG_DROPS = 16'h1280;
  localparam bit [15:0] REG_QUEUE_OCC = 16'h2000;
  localparam bit [15:0] REG_QUEUE_PEAK = 16'h2080;
  localparam bit [15:0] REG_PAIR_OCC = 16'h2100;
  localparam bit [15:0] REG_PAIR_HEADROOM = 16'h2180;
  localparam bit [15:0] REG_PAIR_PEAK = 16'h2200;
  localparam bit [15:0] REG_SHARED_POOL = 16'h2280;
  localparam bit [15:0] REG_SHARED_USED = 16'h2284;
  localparam bit [15:0] REG_CELLS_USED = 16'h2288;
  localparam bit [15:0] REG_SHARED_PEAK = 16'h228C;
  localparam bit [15:0] REG_CELLS_PEAK = 16'h2290;

  localparam bit [31:0] ID_VALUE = 32'h4252_544D;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] CONTROL_RESET = 32'h0000_0F0F;
  localparam bit [31:0] CLASS_MODE_RESET = 32'h0000_0660;
  localparam int CONFIG_APPLY_CLOCKS = 150;
  localparam int REGISTER_WRITE_CLOCKS = 3;
  localparam int SHARED_RECOMPUTE_CLOCKS = 100;

  localparam bit [31:0] ERROR_LOSSLESS = 32'h1;
  localparam bit [31:0] ERROR_REFUSED = 32'h2;
  localparam bit [31:0] ERROR_SATURATED = 32'h4;

  function automatic bit [15:0] class_reg(bit [15:0] base, int tclass);
    return base + 16'(16 * tclass);
  endfunction

  // Reset watch
  longint reset_end_cycle;
  longint tready_first_cycle;

  // Sticky errors that the test expects to have been raised
  bit [31:0] error_expected;

  // Sender modes
  localparam int XOFF_IGNORE = 0;
  localparam int XOFF_HONOUR = 1;

  // Ingress senders
  int send_queue[PORTS][CLASSES][$];
  int gap_percent[PORTS];
  int xoff_mode[PORTS];
  int xoff_delay[PORTS];
  bit junk_fields[PORTS];
  bit sender_hold[PORTS];
  longint in_beats[PORTS];
  longint in_packets[PORTS];
  longint in_first_beats[PORTS];
  longint in_last_cycle[PORTS];

  // Egress monitors
  int ready_percent[PORTS];
  bit ready_hold[PORTS];
  longint out_beats[PORTS];
  longint out_packets[PORTS];
  longint out_bubbles[PORTS];
  longint out_starts[PORTS];
  longint out_start_cycle[PORTS];
  int out_start_class[PORTS];
  longint out_first_cycle[PORTS];
  longint out_last_cycle[PORTS];
  int pause_start_worst[PORTS];
  longint pause_fall_cycle[PORTS][CLASSES];

  // Pause drive, and random pause with a chance per clock of a change on the
  // classes that pause_flip_classes marks
  bit pause_level[PORTS][CLASSES];
  int pause_flip_per_mille;
  bit [CLASSES-1:0] pause_flip_classes[PORTS];

  // xoff seen at the ports
  longint xoff_rises[PORTS][CLASSES];
  longint xoff_falls[PORTS][CLASSES];
  bit xoff_now[PORTS][CLASSES];
  longint xoff_rise_cycle[PORTS][CLASSES];
  longint xoff_fall_cycle[PORTS][CLASSES];

  // The end-of-test check of ERROR is skipped by a test that clears it itself
  bit error_check;

  // irq and reset watch
  bit reset_low;

  function automatic void bfm_init();
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < CLASSES; c++) begin
        send_queue[p][c].delete();
        pause_level[p][c] = 1'b0;
        pause_fall_cycle[p][c] = -1;
        xoff_rises[p][c] = 0;
        xoff_falls[p][c] = 0;
        xoff_now[p][c] = 1'b0;
        xoff_rise_cycle[p][c] = -1;
        xoff_fall_cycle[p][c] = -1;
      end
      gap_percent[p] = 0;
      xoff_mode[p] = XOFF_IGNORE;
      xoff_delay[p] = 0;
      junk_fields[p] = 1'b0;
      sender_hold[p] = 1'b0;
      ready_percent[p] = 100;
      ready_hold[p] = 1'b0;
      pause_flip_classes[p] = '1;
    end
    pause_flip_per_mille = 0;
    error_expected = '0;
    error_check = 1'b1;
    stats_clear();
  endfunction

  function automatic void stats_clear();
    for (int p = 0; p < PORTS; p++) begin
      in_beats[p] = 0;
      in_packets[p] = 0;
      in_first_beats[p] = 0;
      in_last_cycle[p] = -1;
      out_beats[p] = 0;
      out_packets[p] = 0;
      out_bubbles[p] = 0;
      out_starts[p] = 0;
      out_start_cycle[p] = -1;
      out_start_class[p] = -1;
      out_first_cycle[p] = -1;
      out_last_cycle[p] = -1;
      pause_start_worst[p] = -1;
    end
  endfunction

  // Queue a packet on its sender, and give its number
  function automatic int send(int ingress, int egress, int tclass, int length, int bytes = -1,
                              bit error = 1'b0);
    int id;
    id = new_packet(ingress, egress, tclass, length, bytes, error);
    send_queue[ingress][tclass&7].push_back(id);
    return id;
  endfunction

  function automatic int waiting_to_send();
    int count;
    count = 0;
    for (int p = 0; p < PORTS; p++)
    for (int c = 0; c < CLASSES; c++) count += send_queue[p][c].size();
    return count;
  endfunction

  function automatic int port_waiting(int ingress);
    int count;
    count = 0;
    for (int c = 0; c < CLASSES; c++) count += send_queue[ingress][c].size();
    return count;
  endfunction

endpackage
