// Transaction-level reference model of Barite-TM
// Model arithmetic runs in int and longint, which is intended
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package brl_tm_ref_pkg;

  // Build sizes
`ifdef BRL_TM_BUILD_LARGE
  localparam int CELLS = 16384;
  localparam bit LARGE_BUILD = 1'b1;
  localparam int FREE_LIST_INIT_CLOCKS = 16500;
`else
  localparam int CELLS = 2048;
  localparam bit LARGE_BUILD = 1'b0;
  localparam int FREE_LIST_INIT_CLOCKS = 2100;
`endif

  // Figures of the interface specification
  localparam int PORTS = 4;
  localparam int CLASSES = 8;
  localparam int QUEUES = 32;
  localparam int PAIRS = 32;
  localparam int FLOWS = PORTS * QUEUES;
  localparam int BEAT_BYTES = 32;
  localparam int CELL_BYTES = 128;
  localparam int LARGEST_BYTES = 9216;
  localparam int LARGEST_CELLS = 72;
  localparam int LATENCY_LIMIT = 32;
  localparam int PAUSE_LIMIT = 32;
  localparam int QUEUED_LIMIT = 84;
  localparam int COUNT_AGE = 50;
  localparam int START_LIMIT = 18;
  localparam int XOFF_FOLLOW = 4;
  localparam int HR_BASE = 140;

  // Drop reasons, numbered as the counters are
  localparam int DROP_DEST = 0;
  localparam int DROP_LENGTH = 1;
  localparam int DROP_ADMIT = 2;
  localparam int DROP_LOSSLESS = 3;
  localparam int DROP_SHORT = 4;
  localparam int DROP_LONG = 5;
  localparam int DROP_ERROR = 6;
  localparam int REASONS = 7;
  localparam int NO_REASON = -1;

  // Admission pools, as recorded with a packet
  localparam int POOL_MIN = 0;
  localparam int POOL_SHARED = 1;
  localparam int POOL_RESERVE = 2;
  localparam int POOL_HEADROOM = 3;
  localparam int POOL_DROP = -1;

  // Packet states
  localparam int ST_WAITING = 0;
  localparam int ST_SENDING = 1;
  localparam int ST_SENT = 2;
  localparam int ST_DELIVERED = 3;
  localparam int ST_CUT = 4;
  localparam int ST_LOST_RESET = 5;

  // Window assumptions of the occupancy bounds
  // An admission decision is taken within ADMIT_WINDOW clocks of the first
  // beat, which covers the 64 beats that the ingress FIFO may hold ahead of
  // it, and a release is applied within RELEASE_WINDOW clocks of the last
  // egress beat or of the replay that follows a last-beat drop. Both are
  // generous, because a wider window only loosens the bound.
  localparam int ADMIT_WINDOW = 192;
  localparam int RELEASE_WINDOW = 64;
  localparam int REPLAY_WINDOW = 2 * LARGEST_CELLS + RELEASE_WINDOW;

  typedef struct {
    int     ingress;
    int     egress;
    int     tclass;
    int     length;
    int     bytes;
    bit     error;
    int     first_reason;
    int     last_reason;
    bit     may_refuse;
    bit     refusal_ruled_out;
    bit     passed;
    bit     lossless;
    bit     mode_uncertain;
    bit     exact;
    int     state;
    int     epoch;
    longint first_in;
    longint last_in;
    longint first_out;
    longint last_out;
  } packet_t;

  // Configuration as the model sees it
  typedef struct {
    bit lossless;
    bit strict;
    int egress_alpha;
    int ingress_alpha;
    int min_cells;
    int reserve_cells;
    int headroom_cells;
  } class_cfg_t;

  class_cfg_t class_cfg[CLASSES];
  int quantum[PORTS][CLASSES];
  int xon_offset;
  int mtu;

  // Largest MIN', R' and HR' of each class since the block was last idle
  int min_high[CLASSES];
  int reserve_high[CLASSES];
  int headroom_high[CLASSES];

  // State
  longint cycle;
  int errors;
  int epoch;
  packet_t packets[$];
  int flow_list[FLOWS][$];

  // Admission outcome that a test allows per queue: a packet of a queue
  // marked here may be refused, and every other packet must be admitted.
  bit refuse_allowed[QUEUES];
  bit refuse_pair_allowed[PAIRS];

  // Classes whose mode may change while their packets are in flight, so a
  // refusal of theirs may count as either kind
  bit mode_changing[CLASSES];

  // Bound checks of refused lossy packets are off after a configuration change
  bit bounds_valid;

  // Egress results
  longint delivered_count;
  longint delivered_bytes;
  longint delivered_class_bytes[PORTS][CLASSES];
  longint delivered_class_packets[PORTS][CLASSES];

  // Expected counts
  // Every sent packet of the epoch that was not delivered was dropped once.
  // A packet that could have been refused at admission is counted either as a
  // refusal or under its last-beat reason, so each reason gets a range, while
  // the total is exact.
  int reason_min[REASONS];
  int reason_max[REASONS];
  int drops_total;
  int queue_drop_min[QUEUES];
  int queue_drop_max[QUEUES];
  int pair_drop_min[PAIRS];
  int pair_drop_max[PAIRS];
  longint queue_packets[QUEUES];
  longint queue_bytes[QUEUES];

  // Occupancy bounds of refused lossy packets
  // A refused packet P of queue q is allowed only if, over P's decision
  // window, q could have held so many cells that neither MIN nor the shared
  // pool could take it. Each held packet is counted from ADMIT_WINDOW clocks
  // before its first beat to RELEASE_WINDOW clocks after its last egress
  // beat, so the cells counted bound the true occupancy from above. The sweep
  // runs over the events sorted by time.
  typedef struct {
    longint when;
    int     kind;
    int     id;
  } event_t;

  int refused_checked;
  int refused_allowed_by_bound;
  int refused_possible;
  int refusals_ruled_out;

  // Exact admission model
  // Tests that let the block settle after every packet, with every egress
  // paused or idle, get the exact pool of each packet from this model. It
  // follows the rules of the Admission and PFC section in order.
  int min_held[QUEUES];
  int queue_shared[QUEUES];
  int queue_cells[QUEUES];
  int reserve_held[PAIRS];
  int pair_shared[PAIRS];
  int headroom_held[PAIRS];
  int shared_used;
  int pool_of[int];
  bit xoff_state[PAIRS];

  // High-water marks, raised by admissions only and zeroed by CONTROL[17]
  int queue_peak[QUEUES];
  int pair_peak[PAIRS];
  int shared_peak;
  int cells_peak;

  // The model's functions are static methods, so that Verilator compiles each
  // once rather than inlining it, with its loops unrolled, at every call.
  class model;

    // Reporting
    static function automatic void fail(string message);
      errors++;
      if (errors <= 30) $display("ERROR [%0d] %s", cycle, message);
      if (errors == 30) $display("ERROR further errors are counted only");
    endfunction

    static function automatic void note(string message);
      $display("[%0d] %s", cycle, message);
    endfunction

    // Alpha code k is 2^(k - 6), and a fractional threshold rounds down
    static function automatic longint alpha_times(int code, longint value);
      if (value <= 0) return 0;
      if (code >= 6) return value << (code - 6);
      return value >> (6 - code);
    endfunction

    static function automatic int cells_of(int length);
      return (length + CELL_BYTES - 1) / CELL_BYTES;
    endfunction

    static function automatic int beats_of(int bytes);
      return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    static function automatic int queue_of(int egress, int tclass);
      return 8 * egress + tclass;
    endfunction

    static function automatic int headroom_for(int response_delay);
      return response_delay + HR_BASE;
    endfunction

    // Payload
    // Every byte is a function of the packet number and its offset, so that a
    // delivered packet is checked without a stored copy.
    static function automatic bit [31:0] payload_word(int id, int word);
      bit [31:0] x;
      x = id * 32'h9E37_79B1 ^ word * 32'h85EB_CA77 ^ 32'h1234_5678;
      x ^= x >> 15;
      x *= 32'h2C1B_3C6D;
      x ^= x >> 12;
      x *= 32'h297A_2D39;
      x ^= x >> 15;
      return x;
    endfunction

    static function automatic bit [255:0] payload_beat(int id, int beat);
      bit [255:0] data;
      for (int w = 0; w < 8; w++) data[32*w+:32] = payload_word(id, 8 * beat + w);
      return data;
    endfunction

    static function automatic bit [255:0] keep_mask(int bytes_in_beat);
      bit [255:0] mask;
      mask = '0;
      for (int b = 0; b < bytes_in_beat; b++) mask[8*b+:8] = 8'hFF;
      return mask;
    endfunction

    // Defaults
    // The register reset values: every class lossy and DWRR with a quantum of
    // 2,048 bytes, MIN of 8 cells, alpha 1, an MTU of the largest packet and an
    // xon offset of 16 cells.
    static function automatic void config_defaults();
      for (int c = 0; c < CLASSES; c++) begin
        class_cfg[c].lossless = 1'b0;
        class_cfg[c].strict = 1'b0;
        class_cfg[c].egress_alpha = 6;
        class_cfg[c].ingress_alpha = 6;
        class_cfg[c].min_cells = 8;
        class_cfg[c].reserve_cells = 0;
        class_cfg[c].headroom_cells = 0;
        for (int p = 0; p < PORTS; p++) quantum[p][c] = 2048;
      end
      xon_offset = 16;
      mtu = LARGEST_BYTES;
      config_high_reset();
    endfunction

    static function automatic void model_init();
      cycle = 0;
      errors = 0;
      epoch = 0;
      packets.delete();
      for (int f = 0; f < FLOWS; f++) flow_list[f].delete();
      for (int q = 0; q < QUEUES; q++) refuse_allowed[q] = 1'b0;
      for (int pair = 0; pair < PAIRS; pair++) refuse_pair_allowed[pair] = 1'b0;
      for (int c = 0; c < CLASSES; c++) mode_changing[c] = 1'b0;
      bounds_valid = 1'b1;
      delivered_count = 0;
      delivered_bytes = 0;
      for (int p = 0; p < PORTS; p++)
      for (int c = 0; c < CLASSES; c++) begin
        delivered_class_bytes[p][c] = 0;
        delivered_class_packets[p][c] = 0;
      end
    endfunction

    // Configured pools
    // The shared pool as configured, before any held excess of a shrunk reserve
    static function automatic int configured_shared();
      int s;
      s = CELLS;
      for (int c = 0; c < CLASSES; c++) begin
        if (class_cfg[c].lossless)
          s -= PORTS * (class_cfg[c].reserve_cells + class_cfg[c].headroom_cells);
        else s -= PORTS * class_cfg[c].min_cells;
      end
      return s;
    endfunction

    // Lowest S under traffic
    // Cells held in a MIN, reserve or headroom never exceed the largest size
    // that the pool has had since they were admitted, so the buffer less the
    // highs, with the current configuration folded in, bounds S from below
    // whatever the counts at the class write's check.
    static function automatic void config_high_reset();
      for (int c = 0; c < CLASSES; c++) begin
        min_high[c] = class_cfg[c].lossless ? 0 : class_cfg[c].min_cells;
        reserve_high[c] = class_cfg[c].lossless ? class_cfg[c].reserve_cells : 0;
        headroom_high[c] = class_cfg[c].lossless ? class_cfg[c].headroom_cells : 0;
      end
    endfunction

    static function automatic void config_high_update();
      for (int c = 0; c < CLASSES; c++) begin
        if (!class_cfg[c].lossless && class_cfg[c].min_cells > min_high[c])
          min_high[c] = class_cfg[c].min_cells;
        if (class_cfg[c].lossless && class_cfg[c].reserve_cells > reserve_high[c])
          reserve_high[c] = class_cfg[c].reserve_cells;
        if (class_cfg[c].lossless && class_cfg[c].headroom_cells > headroom_high[c])
          headroom_high[c] = class_cfg[c].headroom_cells;
      end
    endfunction

    static function automatic int shared_floor();
      int s;
      s = CELLS;
      for (int c = 0; c < CLASSES; c++) begin
        s -= PORTS * ((!class_cfg[c].lossless && class_cfg[c].min_cells > min_high[c]) ?
                      class_cfg[c].min_cells : min_high[c]);
        s -= PORTS * ((class_cfg[c].lossless && class_cfg[c].reserve_cells > reserve_high[c]) ?
                      class_cfg[c].reserve_cells : reserve_high[c]);
        s -= PORTS * ((class_cfg[c].lossless && class_cfg[c].headroom_cells > headroom_high[c]) ?
                      class_cfg[c].headroom_cells : headroom_high[c]);
      end
      return s;
    endfunction

    // A configuration is refused when S falls below zero or a lossless class
    // has R below one largest packet plus the xon offset.
    static function automatic bit config_legal();
      if (configured_shared() < 0) return 1'b0;
      for (int c = 0; c < CLASSES; c++)
      if (class_cfg[c].lossless && class_cfg[c].reserve_cells < LARGEST_CELLS + xon_offset)
        return 1'b0;
      return 1'b1;
    endfunction

    // Packets
    static function automatic int new_packet(int ingress, int egress, int tclass, int length, int bytes = -1,
                                      bit error = 1'b0);
      packet_t p;
      p.ingress = ingress;
      p.egress = egress;
      p.tclass = tclass;
      p.length = length;
      p.bytes = (bytes < 0) ? length : bytes;
      if (p.bytes < 1) p.bytes = 1;
      p.error = error;
      p.first_reason = NO_REASON;
      p.last_reason = NO_REASON;
      if (egress > 3 || tclass > 7) p.first_reason = DROP_DEST;
      else if (length == 0 || length > mtu) p.first_reason = DROP_LENGTH;
      if (error) p.last_reason = DROP_ERROR;
      else if (p.bytes < length) p.last_reason = DROP_SHORT;
      else if (p.bytes > length) p.last_reason = DROP_LONG;
      p.lossless = (p.first_reason == NO_REASON) && class_cfg[tclass].lossless;
      p.mode_uncertain = (p.first_reason == NO_REASON) && mode_changing[tclass];
    p.exact = 1'b0;
      p.may_refuse = 1'b0;
      p.refusal_ruled_out = 1'b0;
      p.passed = 1'b0;
      if (p.first_reason == NO_REASON) begin
        if (p.lossless || p.mode_uncertain) p.may_refuse |= refuse_pair_allowed[8*ingress+tclass];
        if (!p.lossless || p.mode_uncertain) p.may_refuse |= refuse_allowed[queue_of(egress, tclass)];
      end
      p.state = ST_WAITING;
      p.epoch = epoch;
      p.first_in = -1;
      p.last_in = -1;
      p.first_out = -1;
      p.last_out = -1;
      packets.push_back(p);
      return packets.size() - 1;
    endfunction

    static function automatic int flow_of(int id);
      return QUEUES * packets[id].ingress + queue_of(packets[id].egress, packets[id].tclass);
    endfunction

    // Sender events
    static function automatic void first_accepted(int id);
      packets[id].state = ST_SENDING;
      packets[id].epoch = epoch;
      packets[id].first_in = cycle;
    endfunction

    static function automatic void last_accepted(int id);
      packets[id].state = ST_SENT;
      packets[id].last_in = cycle;
      if (packets[id].first_reason == NO_REASON) flow_list[flow_of(id)].push_back(id);
    endfunction

    static function automatic void cut_by_reset(int id);
      packets[id].state = ST_CUT;
    endfunction

    // Reset
    // Every packet not yet delivered is lost, and counters start again, so the
    // later checks look at the new epoch only.
    static function automatic void reset_seen();
      foreach (packets[id])
      if (packets[id].state == ST_SENDING || packets[id].state == ST_SENT)
        packets[id].state = ST_LOST_RESET;
      for (int f = 0; f < FLOWS; f++) flow_list[f].delete();
      epoch++;
      delivered_count = 0;
      delivered_bytes = 0;
      for (int p = 0; p < PORTS; p++)
      for (int c = 0; c < CLASSES; c++) begin
        delivered_class_bytes[p][c] = 0;
        delivered_class_packets[p][c] = 0;
      end
      config_defaults();
    endfunction

    // A delivered packet is the first packet of its flow that it equals byte
    // for byte. The packets before it in the flow were dropped, which must be
    // allowed for each of them.
    static function automatic bit same_payload(int id, int egress, ref bit [255:0] beats[$], input int bytes);
      int last_bytes;
      if (packets[id].bytes != bytes || packets[id].egress != egress) return 1'b0;
      for (int b = 0; b < beats.size(); b++) begin
        if (b == beats.size() - 1) begin
          last_bytes = bytes - BEAT_BYTES * b;
          if (((beats[b] ^ payload_beat(id, b)) & keep_mask(last_bytes)) != '0) return 1'b0;
        end else if (beats[b] != payload_beat(id, b)) return 1'b0;
      end
      return 1'b1;
    endfunction

    static function automatic bit may_vanish(int id);
      return packets[id].first_reason != NO_REASON || packets[id].last_reason != NO_REASON ||
          packets[id].may_refuse;
    endfunction

    static function automatic void delivered(int egress, int tclass, int ingress, ref bit [255:0] beats[$],
                                      input int bytes, input longint first_out,
                                      input longint last_out);
      int flow;
      int found;
      int id;
      flow = QUEUES * ingress + queue_of(egress, tclass);
      found = -1;
      foreach (flow_list[flow][k]) begin
        if (same_payload(flow_list[flow][k], egress, beats, bytes)) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "egress %0d: packet of %0d bytes, class %0d, ingress %0d matches no packet of its flow (%0d waiting%s)",
             egress, bytes, tclass, ingress, flow_list[flow].size(),
             flow_list[flow].size() != 0 ? $sformatf(
                 ", first of %0d bytes", packets[flow_list[flow][0]].bytes) : ""));
        return;
      end
      for (int k = 0; k < found; k++) begin
        id = flow_list[flow][0];
        void'(flow_list[flow].pop_front());
        packets[id].passed = 1'b1;
        if (!may_vanish(id))
          fail($sformatf(
               "egress %0d: packet %0d of flow %0d (%0d bytes) was passed by a later one of its flow",
               egress, id, flow, packets[id].bytes));
      end
      id = flow_list[flow].pop_front();
      if (packets[id].last_reason != NO_REASON)
        fail($sformatf("egress %0d: packet %0d was delivered, but it fails the last-beat checks (reason %0d)",
                       egress, id, packets[id].last_reason));
      if (first_out <= packets[id].last_in)
        fail($sformatf("egress %0d: packet %0d started at %0d, before its last ingress beat at %0d",
                       egress, id, first_out, packets[id].last_in));
      packets[id].state = ST_DELIVERED;
      packets[id].first_out = first_out;
      packets[id].last_out = last_out;
      delivered_count++;
      delivered_bytes += bytes;
      delivered_class_bytes[egress][tclass] += bytes;
      delivered_class_packets[egress][tclass]++;
    endfunction

    // Packets of the current epoch still owed to the egress
    static function automatic int outstanding();
      int count;
      count = 0;
      for (int f = 0; f < FLOWS; f++)
      foreach (flow_list[f][k]) if (!may_vanish(flow_list[f][k])) count++;
      return count;
    endfunction

    static function automatic int unfinished_senders();
      int count;
      count = 0;
      foreach (packets[id])
      if (packets[id].epoch == epoch && (packets[id].state == ST_WAITING ||
                                         packets[id].state == ST_SENDING))
        count++;
      return count;
    endfunction

    static function automatic void expected_counts();
      int q;
      int pair;
      for (int r = 0; r < REASONS; r++) begin
        reason_min[r] = 0;
        reason_max[r] = 0;
      end
      drops_total = 0;
      for (int k = 0; k < QUEUES; k++) begin
        queue_drop_min[k] = 0;
        queue_drop_max[k] = 0;
        pair_drop_min[k] = 0;
        pair_drop_max[k] = 0;
        queue_packets[k] = 0;
        queue_bytes[k] = 0;
      end
      foreach (packets[id]) begin
        if (packets[id].epoch != epoch || packets[id].state == ST_CUT ||
            packets[id].state == ST_WAITING || packets[id].state == ST_SENDING)
          continue;
        q = queue_of(packets[id].egress & 3, packets[id].tclass & 7);
        pair = 8 * packets[id].ingress + (packets[id].tclass & 7);
        if (packets[id].state == ST_DELIVERED) begin
          queue_packets[q]++;
          queue_bytes[q] += packets[id].length;
          continue;
        end
        drops_total++;
        if (packets[id].first_reason != NO_REASON) begin
          reason_min[packets[id].first_reason]++;
          reason_max[packets[id].first_reason]++;
        end else if (packets[id].may_refuse && packets[id].mode_uncertain) begin
          reason_max[DROP_LOSSLESS]++;
          pair_drop_max[pair]++;
          reason_max[DROP_ADMIT]++;
          queue_drop_max[q]++;
          if (packets[id].last_reason != NO_REASON) reason_max[packets[id].last_reason]++;
        end else if (packets[id].may_refuse && !packets[id].refusal_ruled_out) begin
          if (packets[id].lossless) begin
            reason_max[DROP_LOSSLESS]++;
            pair_drop_max[pair]++;
          end else begin
            reason_max[DROP_ADMIT]++;
            queue_drop_max[q]++;
          end
          if (packets[id].last_reason != NO_REASON) reason_max[packets[id].last_reason]++;
          else begin
            if (packets[id].lossless) begin
              reason_min[DROP_LOSSLESS]++;
              pair_drop_min[pair]++;
            end else begin
              reason_min[DROP_ADMIT]++;
              queue_drop_min[q]++;
            end
          end
        end else if (packets[id].last_reason != NO_REASON) begin
          reason_min[packets[id].last_reason]++;
          reason_max[packets[id].last_reason]++;
        end
      end
    endfunction

    // Every packet owed to the egress has left, and no sender is mid-packet
    static function automatic void check_accounted();
      for (int f = 0; f < FLOWS; f++)
      foreach (flow_list[f][k]) begin
        if (!may_vanish(flow_list[f][k]))
          fail($sformatf("packet %0d of flow %0d (%0d bytes, ingress %0d) was never delivered",
                         flow_list[f][k], f, packets[flow_list[f][k]].bytes,
                         packets[flow_list[f][k]].ingress));
      end
    endfunction

    // Before a reset only the packets passed by a later one of their flow are
    // known to be dropped, and every other packet in flight counts as held up
    // to the reset.
    static function automatic void check_refusals(bit before_reset = 1'b0);
      event_t events[$];
      event_t e;
      int held_queue[QUEUES];
      int held_total;
      int q;
      int c;
      int n;
      int shared;
      longint threshold;
      refused_checked = 0;
      refused_allowed_by_bound = 0;
      refused_possible = 0;
      refusals_ruled_out = 0;
      foreach (packets[id]) packets[id].refusal_ruled_out = 1'b0;
      if (!bounds_valid) return;
      foreach (packets[id]) begin
        if (before_reset && packets[id].epoch == epoch && packets[id].first_reason == NO_REASON &&
            packets[id].first_in >= 0 && packets[id].state != ST_DELIVERED &&
            !packets[id].passed) begin
          e.when = packets[id].first_in - ADMIT_WINDOW;
          e.kind = 0;
          e.id = id;
          events.push_back(e);
          continue;
        end
        if (packets[id].epoch != epoch || packets[id].first_reason != NO_REASON ||
            packets[id].last_in < 0 || packets[id].state == ST_CUT ||
            packets[id].state == ST_LOST_RESET)
          continue;
        if (packets[id].state == ST_DELIVERED) begin
          e.when = packets[id].first_in - ADMIT_WINDOW;
          e.kind = 0;
          e.id = id;
          events.push_back(e);
          e.when = packets[id].last_out + RELEASE_WINDOW;
          e.kind = 2;
          events.push_back(e);
        end else if (packets[id].may_refuse && !packets[id].lossless) begin
          e.when = packets[id].first_in;
          e.kind = 1;
          e.id = id;
          events.push_back(e);
          if (packets[id].last_reason != NO_REASON) begin
            e.when = packets[id].first_in - ADMIT_WINDOW;
            e.kind = 0;
            events.push_back(e);
            e.when = packets[id].last_in + REPLAY_WINDOW;
            e.kind = 2;
            events.push_back(e);
          end
        end else if (packets[id].last_reason != NO_REASON) begin
          e.when = packets[id].first_in - ADMIT_WINDOW;
          e.kind = 0;
          e.id = id;
          events.push_back(e);
          e.when = packets[id].last_in + REPLAY_WINDOW;
          e.kind = 2;
          events.push_back(e);
        end
      end
      events.sort(x) with (x.when * 4 + x.kind);
      for (int k = 0; k < QUEUES; k++) held_queue[k] = 0;
      held_total = 0;
      shared = configured_shared();
      foreach (events[k]) begin
        e = events[k];
        q = queue_of(packets[e.id].egress, packets[e.id].tclass);
        c = packets[e.id].tclass;
        n = cells_of(packets[e.id].length);
        case (e.kind)
          0: begin
            held_queue[q] += n;
            held_total += n;
          end
          2: begin
            held_queue[q] -= n;
            held_total -= n;
          end
          default: begin
            // A packet with a last-beat fault is never delivered, so the
            // ports cannot tell a refusal from a last-beat drop. When the
            // bound rules the refusal out, the counters must show the
            // last-beat reason, and only a clean packet is a sure refusal.
            if (packets[e.id].last_reason != NO_REASON) begin
              held_queue[q] -= n;
              held_total -= n;
            end
            threshold = alpha_times(class_cfg[c].egress_alpha, shared - held_total);
            if (held_queue[q] + n <= class_cfg[c].min_cells ||
                (held_queue[q] + n <= threshold && held_total + n <= shared)) begin
              if (packets[e.id].last_reason != NO_REASON) begin
                if (packets[e.id].mode_uncertain) refused_possible++;
                else begin
                  packets[e.id].refusal_ruled_out = 1'b1;
                  refusals_ruled_out++;
                end
              end else if (held_queue[q] + n <= class_cfg[c].min_cells)
                fail($sformatf(
                     "packet %0d of queue %0d refused, but the queue held at most %0d cells of MIN %0d",
                     e.id, q, held_queue[q], class_cfg[c].min_cells));
              else
                fail($sformatf(
                     "packet %0d of queue %0d refused, but at most %0d queue and %0d buffer cells were held (threshold at least %0d, S %0d)",
                     e.id, q, held_queue[q], held_total, threshold, shared));
            end else if (packets[e.id].last_reason != NO_REASON) refused_possible++;
            else refused_allowed_by_bound++;
            if (packets[e.id].last_reason == NO_REASON) refused_checked++;
            else begin
              held_queue[q] += n;
              held_total += n;
            end
          end
        endcase
      end
    endfunction

    static function automatic void occupancy_clear();
      for (int k = 0; k < QUEUES; k++) begin
        min_held[k] = 0;
        queue_shared[k] = 0;
        queue_cells[k] = 0;
        reserve_held[k] = 0;
        pair_shared[k] = 0;
        headroom_held[k] = 0;
        xoff_state[k] = 1'b0;
      end
      shared_used = 0;
      pool_of.delete();
      peak_clear();
    endfunction

    static function automatic void peak_clear();
      for (int k = 0; k < QUEUES; k++) begin
        queue_peak[k] = 0;
        pair_peak[k]  = 0;
      end
      shared_peak = 0;
      cells_peak  = 0;
    endfunction

    // A queue counts its MIN and shared cells, and a pair its reserve, shared
    // and headroom cells
    static function automatic void peak_update(int q, int pair);
      if (min_held[q] + queue_shared[q] > queue_peak[q])
        queue_peak[q] = min_held[q] + queue_shared[q];
      if (reserve_held[pair] + pair_shared[pair] + headroom_held[pair] > pair_peak[pair])
        pair_peak[pair] = reserve_held[pair] + pair_shared[pair] + headroom_held[pair];
      if (shared_used > shared_peak) shared_peak = shared_used;
      if (cells_used() > cells_peak) cells_peak = cells_used();
    endfunction

    static function automatic int shared_pool();
      int s;
      int c;
      s = CELLS;
      for (int q = 0; q < QUEUES; q++) begin
        c = q % CLASSES;
        s -= (class_cfg[c].lossless ? 0 : class_cfg[c].min_cells) > min_held[q] ?
            (class_cfg[c].lossless ? 0 : class_cfg[c].min_cells) : min_held[q];
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        c = pair % CLASSES;
        s -= (class_cfg[c].lossless ? class_cfg[c].reserve_cells : 0) > reserve_held[pair] ?
            (class_cfg[c].lossless ? class_cfg[c].reserve_cells : 0) : reserve_held[pair];
        s -= (class_cfg[c].lossless ? class_cfg[c].headroom_cells : 0) > headroom_held[pair] ?
            (class_cfg[c].lossless ? class_cfg[c].headroom_cells : 0) : headroom_held[pair];
      end
      return s;
    endfunction

    static function automatic int cells_used();
      int total;
      total = shared_used;
      for (int q = 0; q < QUEUES; q++) total += min_held[q];
      for (int pair = 0; pair < PAIRS; pair++) total += reserve_held[pair] + headroom_held[pair];
      return total;
    endfunction

    static function automatic longint threshold(int alpha_code);
      return alpha_times(alpha_code, shared_pool() - shared_used);
    endfunction

    static function automatic int admit(int id);
      int c;
      int q;
      int pair;
      int n;
      int pool;
      c = packets[id].tclass;
      q = queue_of(packets[id].egress, c);
      pair = 8 * packets[id].ingress + c;
      n = cells_of(packets[id].length);
      pool = POOL_DROP;
      if (cells_used() + n > CELLS) begin
        take(id, pool);
        return pool;
      end
      if (!class_cfg[c].lossless) begin
        if (min_held[q] + n <= class_cfg[c].min_cells) pool = POOL_MIN;
        else if (queue_shared[q] + n <= threshold(class_cfg[c].egress_alpha) &&
                 shared_used + n <= shared_pool())
          pool = POOL_SHARED;
      end else begin
        if (reserve_held[pair] + n <= class_cfg[c].reserve_cells) pool = POOL_RESERVE;
        else if (pair_shared[pair] + n <= threshold(class_cfg[c].ingress_alpha) &&
                 shared_used + n <= shared_pool())
          pool = POOL_SHARED;
        else if (headroom_held[pair] + n <= class_cfg[c].headroom_cells) pool = POOL_HEADROOM;
      end
      take(id, pool);
      return pool;
    endfunction

    static function automatic void take(int id, int pool);
      int q;
      int pair;
      int n;
      q = queue_of(packets[id].egress, packets[id].tclass);
      pair = 8 * packets[id].ingress + packets[id].tclass;
      n = cells_of(packets[id].length);
      pool_of[id] = pool;
      if (pool == POOL_DROP) return;
      queue_cells[q] += n;
      case (pool)
        POOL_MIN: min_held[q] += n;
        POOL_SHARED: begin
          shared_used += n;
          queue_shared[q] += n;
          pair_shared[pair] += n;
        end
        POOL_RESERVE: reserve_held[pair] += n;
        default: headroom_held[pair] += n;
      endcase
      peak_update(q, pair);
    endfunction

    static function automatic void release_cells(int id);
      int q;
      int pair;
      int n;
      if (!pool_of.exists(id) || pool_of[id] == POOL_DROP) return;
      q = queue_of(packets[id].egress, packets[id].tclass);
      pair = 8 * packets[id].ingress + packets[id].tclass;
      n = cells_of(packets[id].length);
      queue_cells[q] -= n;
      case (pool_of[id])
        POOL_MIN: min_held[q] -= n;
        POOL_SHARED: begin
          shared_used -= n;
          queue_shared[q] -= n;
          pair_shared[pair] -= n;
        end
        POOL_RESERVE: reserve_held[pair] -= n;
        default: headroom_held[pair] -= n;
      endcase
      pool_of.delete(id);
    endfunction

    // Room of a pair and its xoff, with the hysteresis of the xoff rules
    static function automatic longint room(int pair);
      int c;
      longint unused;
      longint above;
      c = pair % CLASSES;
      unused = class_cfg[c].reserve_cells - reserve_held[pair];
      if (unused < 0) unused = 0;
      above = threshold(class_cfg[c].ingress_alpha) - pair_shared[pair];
      if (above < 0) above = 0;
      return unused + above;
    endfunction

    static function automatic void xoff_update();
      int c;
      for (int pair = 0; pair < PAIRS; pair++) begin
        c = pair % CLASSES;
        if (!class_cfg[c].lossless) xoff_state[pair] = 1'b0;
        else if (room(pair) < LARGEST_CELLS || headroom_held[pair] != 0) xoff_state[pair] = 1'b1;
        else if (room(pair) >= LARGEST_CELLS + xon_offset) xoff_state[pair] = 1'b0;
      end
    endfunction

  endclass

  function automatic void fail(string message);
    model::fail(message);
  endfunction

  function automatic void note(string message);
    model::note(message);
  endfunction

  function automatic longint alpha_times(int code, longint value);
    return model::alpha_times(code, value);
  endfunction

  function automatic int cells_of(int length);
    return model::cells_of(length);
  endfunction

  function automatic int beats_of(int bytes);
    return model::beats_of(bytes);
  endfunction

  function automatic int queue_of(int egress, int tclass);
    return model::queue_of(egress, tclass);
  endfunction

  function automatic int headroom_for(int response_delay);
    return model::headroom_for(response_delay);
  endfunction

  function automatic bit [31:0] payload_word(int id, int word);
    return model::payload_word(id, word);
  endfunction

  function automatic bit [255:0] payload_beat(int id, int beat);
    return model::payload_beat(id, beat);
  endfunction

  function automatic bit [255:0] keep_mask(int bytes_in_beat);
    return model::keep_mask(bytes_in_beat);
  endfunction

  function automatic void config_defaults();
    model::config_defaults();
  endfunction

  function automatic void model_init();
    model::model_init();
  endfunction

  function automatic int configured_shared();
    return model::configured_shared();
  endfunction

  function automatic bit config_legal();
    return model::config_legal();
  endfunction

  function automatic void config_high_reset();
    model::config_high_reset();
  endfunction

  function automatic void config_high_update();
    model::config_high_update();
  endfunction

  function automatic int shared_floor();
    return model::shared_floor();
  endfunction

  function automatic int new_packet(int ingress, int egress, int tclass, int length, int bytes = -1,
                                    bit error = 1'b0);
    return model::new_packet(ingress, egress, tclass, length, bytes, error);
  endfunction

  function automatic int flow_of(int id);
    return model::flow_of(id);
  endfunction

  function automatic void first_accepted(int id);
    model::first_accepted(id);
  endfunction

  function automatic void last_accepted(int id);
    model::last_accepted(id);
  endfunction

  function automatic void cut_by_reset(int id);
    model::cut_by_reset(id);
  endfunction

  function automatic void reset_seen();
    model::reset_seen();
  endfunction

  function automatic bit same_payload(int id, int egress, ref bit [255:0] beats[$], input int bytes);
    return model::same_payload(id, egress, beats, bytes);
  endfunction

  function automatic bit may_vanish(int id);
    return model::may_vanish(id);
  endfunction

  function automatic void delivered(int egress, int tclass, int ingress, ref bit [255:0] beats[$],
                                    input int bytes, input longint first_out,
                                    input longint last_out);
    model::delivered(egress, tclass, ingress, beats, bytes, first_out, last_out);
  endfunction

  function automatic int outstanding();
    return model::outstanding();
  endfunction

  function automatic int unfinished_senders();
    return model::unfinished_senders();
  endfunction

  function automatic void expected_counts();
    model::expected_counts();
  endfunction

  function automatic void check_accounted();
    model::check_accounted();
  endfunction

  function automatic void check_refusals(bit before_reset = 1'b0);
    model::check_refusals(before_reset);
  endfunction

  function automatic void occupancy_clear();
    model::occupancy_clear();
  endfunction

  function automatic void peak_clear();
    model::peak_clear();
  endfunction

  function automatic int shared_pool();
    return model::shared_pool();
  endfunction

  function automatic int cells_used();
    return model::cells_used();
  endfunction

  function automatic longint threshold(int alpha_code);
    return model::threshold(alpha_code);
  endfunction

  function automatic int admit(int id);
    return model::admit(id);
  endfunction

  function automatic void take(int id, int pool);
    model::take(id, pool);
  endfunction

  function automatic void release_cells(int id);
    model::release_cells(id);
  endfunction

  function automatic longint room(int pair);
    return model::room(pair);
  endfunction

  function automatic void xoff_update();
    model::xoff_update();
  endfunction
endpackage
