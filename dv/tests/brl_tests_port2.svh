// Top-level tests at the register, command, lookup and result ports

localparam realtime PORT_SKEW = 0.1ns;
localparam int RING_CLOCKS = 256;

// Model counts after the events of one clock
typedef struct packed {
  int cpl_ok;
  int cpl_full;
  int cpl_notfound;
  int cpl_duplicate;
  int cpl_invalid;
  int malformed_done;
  int malformed_sent;
  int malformed_counted;
  int lookups;
  bit [31:0] last_error;
  int v4_low;
  int v4_high;
  int v6_low;
  int v6_high;
  int host_low;
  int host_high;
  bit version;
  bit version_either;
} port_counts_t;

// Port monitor state
static bit port_watch;
static bit port_keep_counts;
static longint port_clock;
static longint port_accepts[$];
static longint port_last_result;
static longint port_last_accept;
static longint port_last_cmd_beat;
static longint port_last_cpl;
static int port_outstanding;
static int port_outstanding_max;
static int port_ready_low_run;
static longint port_first_req_ready;
static longint port_first_cmd_ready;
static bit port_expect_ready;
static int port_ready_checked;
static bit port_latency_rule;
static int port_latency_checked;
static bit res_ready_ring[RING_CLOCKS];
static bit [127:0] port_beats[$];
static int port_malformed_sent;
static int port_malformed_counted;
static bit port_malformed_waiting;
static longint port_last_malformed_beat;
static longint port_last_malformed_event;
static longint snapshot_base;
static port_counts_t snapshots[$];

static function automatic void count_range(input bit [7:0] opcode, inout int low, inout int high);
  if (opcode == OP_ROUTE_ADD) high++;
  if (opcode == OP_ROUTE_DEL) low--;
endfunction

// Model counts now, with each route command in flight taken as done or not
static function automatic port_counts_t counts_now();
  port_counts_t counts;
  counts.cpl_ok = status_count[ST_OK];
  counts.cpl_full = status_count[ST_FULL];
  counts.cpl_notfound = status_count[ST_NOT_FOUND];
  counts.cpl_duplicate = status_count[ST_DUPLICATE];
  counts.cpl_invalid = status_count[ST_INVALID];
  counts.malformed_done = malformed_count;
  counts.malformed_sent = port_malformed_sent;
  counts.malformed_counted = port_malformed_counted;
  counts.lookups = brl_tb.u_sb.lookups_accepted;
  counts.last_error = {4'b0, last_error};
  counts.v4_low = route_count_v4;
  counts.v4_high = route_count_v4;
  counts.v6_low = route_count_v6;
  counts.v6_high = route_count_v6;
  counts.host_low = host_count;
  counts.host_high = host_count;
  counts.version = acl_active_version;
  counts.version_either = 1'b0;
  foreach (brl_tb.u_sb.in_flight[i]) begin
    cmd_t cmd;
    cmd = brl_tb.u_sb.in_flight[i].cmd;
    if (cmd.invalid) continue;
    if (cmd.opcode == OP_ACL_COMMIT) counts.version_either = 1'b1;
    if (cmd.opcode != OP_ROUTE_ADD && cmd.opcode != OP_ROUTE_DEL) continue;
    if (!cmd.fam) count_range(cmd.opcode, counts.v4_low, counts.v4_high);
    else if (cmd.len == 128)
      count_range(cmd.opcode, counts.host_low, counts.host_high);
    else count_range(cmd.opcode, counts.v6_low, counts.v6_high);
  end
  return counts;
endfunction

// One clock of the port monitor. Port signals are sampled at the edge, the model a little later,
// once the scoreboard has taken the same edge.
static task automatic port_monitor();
  while (port_watch) begin
    bit accepted;
    bit transferred;
    bit ready_low;
    bit beat;
    bit [127:0] beat_data;
    bit beat_last;
    bit command_ready;
    @(posedge brl_tb.clk);
    port_clock++;
    accepted = brl_tb.req_valid && brl_tb.req_ready;
    transferred = brl_tb.res_valid && brl_tb.res_ready;
    ready_low = !brl_tb.req_ready;
    beat = brl_tb.cmd_tvalid && brl_tb.cmd_tready;
    beat_data = brl_tb.cmd_tdata;
    beat_last = brl_tb.cmd_tlast;
    command_ready = brl_tb.cmd_tready;
    res_ready_ring[port_clock%RING_CLOCKS] = brl_tb.res_ready;

    if (!brl_tb.rst_n) begin
      port_accepts.delete();
      port_beats.delete();
      port_outstanding = 0;
      port_last_result = -1;
      port_first_req_ready = -1;
      port_first_cmd_ready = -1;
      port_malformed_waiting = 1'b0;
    end else begin
      if (brl_tb.req_ready && port_first_req_ready < 0) port_first_req_ready = port_clock;
      if (brl_tb.cmd_tready && port_first_cmd_ready < 0) port_first_cmd_ready = port_clock;

      if (brl_tb.cpl_tvalid && brl_tb.cpl_tready) port_last_cpl = port_clock;

      // A bad packet counts in the first clock after its last beat with cmd_tready high
      if (port_malformed_waiting && command_ready) begin
        port_malformed_counted++;
        port_malformed_waiting = 1'b0;
        port_last_malformed_event = port_clock;
      end

      // Command framing seen at the port
      if (beat) begin
        port_last_cmd_beat = port_clock;
        port_beats.push_back(beat_data);
        if (beat_last) begin
          cmd_t cmd;
          cmd = decode(port_beats);
          if (cmd.malformed) begin
            port_malformed_sent++;
            port_malformed_waiting = 1'b1;
            port_last_malformed_beat = port_clock;
          end
          port_beats.delete();
        end
      end

      // Intake with the result port free and no update work
      if (port_expect_ready) begin
        port_ready_checked++;
        if (ready_low) fail("req_ready low with res_ready high and the engines idle");
      end
      port_ready_low_run = ready_low ? port_ready_low_run + 1 : 0;

      // A result with nothing ahead of it leaves in its due clock when res_ready is high then
      if (transferred) begin
        longint due;
        if (port_accepts.size() == 0) begin
          fail("result with no lookup outstanding");
        end else begin
          due = port_accepts.pop_front() + LOOKUP_LATENCY;
          if (port_clock < due)
            fail($sformatf("result left %0d clocks before its due clock", due - port_clock));
          else if (port_latency_rule && port_last_result < due &&
                   port_clock - due < RING_CLOCKS && res_ready_ring[due%RING_CLOCKS]) begin
            port_latency_checked++;
            if (port_clock != due)
              fail($sformatf(
                   "result due in clock %0d with res_ready high and nothing ahead left %0d clocks late",
                   due,
                   port_clock - due
                   ));
          end
          port_outstanding--;
        end
        port_last_result = port_clock;
      end
      if (accepted) begin
        port_accepts.push_back(port_clock);
        port_last_accept = port_clock;
        port_outstanding++;
        if (port_outstanding > port_outstanding_max) port_outstanding_max = port_outstanding;
      end
    end

    #(PORT_SKEW * 2);
    if (port_keep_counts) snapshots.push_back(counts_now());
  end
endtask

static task automatic port_watch_start();
  port_watch = 1'b1;
  port_keep_counts = 1'b1;
  port_clock = 0;
  port_accepts.delete();
  port_last_result = -1;
  port_last_accept = -1;
  port_last_cmd_beat = 0;
  port_last_cpl = -1;
  port_outstanding = 0;
  port_outstanding_max = 0;
  port_ready_low_run = 0;
  port_first_req_ready = -1;
  port_first_cmd_ready = -1;
  port_expect_ready = 1'b0;
  port_ready_checked = 0;
  port_latency_rule = 1'b0;
  port_latency_checked = 0;
  port_beats.delete();
  port_malformed_sent = 0;
  port_malformed_counted = 0;
  port_malformed_waiting = 1'b0;
  port_last_malformed_beat = -1;
  port_last_malformed_event = -1;
  snapshots.delete();
  snapshot_base = 1;
  fork
    port_monitor();
  join_none
  @(posedge brl_tb.clk);
  #(PORT_SKEW);
endtask

// Counts after the events of one clock, from the monitor's history
static function automatic port_counts_t counts_at(longint clock);
  longint index;
  if (snapshots.size() == 0) return counts_now();
  index = clock - snapshot_base;
  if (index < 0) index = 0;
  if (index >= snapshots.size()) index = snapshots.size() - 1;
  return snapshots[index];
endfunction

// AXI4-Lite master with its own channel timing, driven a little after the clock edge. A hold of
// 0 keeps the ready high from the start. Clocks are those of the port monitor.
static task automatic timed_read(input bit [11:0] addr, input int hold, output bit [31:0] data,
                                 output bit [1:0] resp, output longint address_clock,
                                 output longint valid_clock);
  bit [31:0] first_data;
  bit [1:0] first_resp;
  int waited;
  int held;
  data = '0;
  resp = 2'b11;
  address_clock = -1;
  valid_clock = -1;
  first_data = '0;
  first_resp = '0;
  waited = 0;
  held = 0;
  #(PORT_SKEW);
  brl_tb.u_axil.axil_arvalid = 1'b1;
  brl_tb.u_axil.axil_araddr = addr;
  brl_tb.u_axil.axil_rready = (hold == 0);
  forever begin
    bit address_now;
    bit valid_now;
    bit ready_now;
    bit [31:0] data_now;
    bit [1:0] resp_now;
    @(posedge brl_tb.clk);
    address_now = brl_tb.axil_arvalid && brl_tb.axil_arready;
    valid_now = brl_tb.axil_rvalid;
    ready_now = brl_tb.axil_rready;
    data_now = brl_tb.axil_rdata;
    resp_now = brl_tb.axil_rresp;
    #(PORT_SKEW);
    if (address_now) begin
      address_clock = port_clock;
      brl_tb.u_axil.axil_arvalid = 1'b0;
    end
    if (valid_now && address_clock < 0 && !address_now)
      fail($sformatf("rvalid before the read address 0x%03h was accepted", addr));
    if (valid_now) begin
      if (valid_clock < 0) begin
        valid_clock = port_clock;
        first_data  = data_now;
        first_resp  = resp_now;
      end else if (data_now != first_data || resp_now != first_resp) begin
        fail($sformatf("read of 0x%03h: rdata or rresp changed with rready low", addr));
      end
      if (ready_now) begin
        data = data_now;
        resp = resp_now;
        brl_tb.u_axil.axil_rready = 1'b0;
        return;
      end
      held++;
      if (held >= hold) brl_tb.u_axil.axil_rready = 1'b1;
    end else if (valid_clock >= 0) begin
      fail($sformatf("read of 0x%03h: rvalid dropped before rready", addr));
    end
    if (++waited > 5000) begin
      fail($sformatf("read of 0x%03h: no response", addr));
      brl_tb.u_axil.axil_arvalid = 1'b0;
      brl_tb.u_axil.axil_rready  = 1'b0;
      return;
    end
  end
endtask

static task automatic timed_write(input bit [11:0] addr, input bit [31:0] data,
                                  input bit [3:0] strb, input int address_delay,
                                  input int data_delay, input int hold, output bit [1:0] resp,
                                  output longint accept_clock, output longint valid_clock);
  longint address_clock;
  longint data_clock;
  bit [1:0] first_resp;
  int waited;
  int held;
  resp = 2'b11;
  address_clock = -1;
  data_clock = -1;
  valid_clock = -1;
  first_resp = '0;
  waited = 0;
  held = 0;
  brl_tb.u_axil.axil_bready = (hold == 0);
  fork
    begin
      repeat (address_delay) @(posedge brl_tb.clk);
      #(PORT_SKEW);
      brl_tb.u_axil.axil_awvalid = 1'b1;
      brl_tb.u_axil.axil_awaddr  = addr;
      while (address_clock < 0) begin
        bit taken;
        @(posedge brl_tb.clk);
        taken = brl_tb.axil_awready;
        #(PORT_SKEW);
        if (taken) address_clock = port_clock;
        else if (++waited > 5000) break;
      end
      brl_tb.u_axil.axil_awvalid = 1'b0;
    end
    begin
      repeat (data_delay) @(posedge brl_tb.clk);
      #(PORT_SKEW);
      brl_tb.u_axil.axil_wvalid = 1'b1;
      brl_tb.u_axil.axil_wdata  = data;
      brl_tb.u_axil.axil_wstrb  = strb;
      while (data_clock < 0) begin
        bit taken;
        @(posedge brl_tb.clk);
        taken = brl_tb.axil_wready;
        #(PORT_SKEW);
        if (taken) data_clock = port_clock;
        else if (++waited > 5000) break;
      end
      brl_tb.u_axil.axil_wvalid = 1'b0;
    end
  join
  accept_clock = (address_clock > data_clock) ? address_clock : data_clock;
  if (address_clock < 0 || data_clock < 0) begin
    fail($sformatf("write of 0x%03h: awready or wready never came", addr));
    brl_tb.u_axil.axil_bready = 1'b0;
    return;
  end
  waited = 0;
  forever begin
    bit valid_now;
    bit ready_now;
    bit [1:0] resp_now;
    @(posedge brl_tb.clk);
    valid_now = brl_tb.axil_bvalid;
    ready_now = brl_tb.axil_bready;
    resp_now = brl_tb.axil_bresp;
    #(PORT_SKEW);
    if (valid_now) begin
      if (valid_clock < 0) begin
        valid_clock = port_clock;
        first_resp  = resp_now;
      end else if (resp_now != first_resp) begin
        fail($sformatf("write of 0x%03h: bresp changed with bready low", addr));
      end
      if (ready_now) begin
        resp = resp_now;
        brl_tb.u_axil.axil_bready = 1'b0;
        return;
      end
      held++;
      if (held >= hold) brl_tb.u_axil.axil_bready = 1'b1;
    end else if (valid_clock >= 0) begin
      fail($sformatf("write of 0x%03h: bvalid dropped before bready", addr));
    end
    if (++waited > 5000) begin
      fail($sformatf("write of 0x%03h: no response", addr));
      brl_tb.u_axil.axil_bready = 1'b0;
      return;
    end
  end
endtask

// Model side of a CONTROL write that was answered OKAY
static function automatic void control_written(bit [31:0] data, bit [3:0] strb);
  if (strb[0]) brl_tb.u_sb.default_action = data[3:0];
  if (strb[1] && data[8]) model_clear_counters();
endfunction

static task automatic read_quiet(input bit [11:0] addr, output bit [31:0] data);
  bit [1:0] resp;
  longint address_clock;
  longint valid_clock;
  timed_read(addr, 0, data, resp, address_clock, valid_clock);
  if (resp != 2'b00) fail($sformatf("read of 0x%03h answered %0d", addr, resp));
endtask

// Commands queued without waiting for them to be sent
static function automatic void post_command(command_request_t request);
  command_requests.push_back(request);
  commands_queued++;
endfunction

static function automatic command_request_t route_request(bit [7:0] opcode, bit [11:0] vrf,
                                                          bit [127:0] pfx, int len, bit [19:0] nh,
                                                          bit fam);
  command_request_t request;
  request = '0;
  request.opcode = opcode;
  request.vrf = vrf;
  request.pfx = pfx;
  request.len = len;
  request.nh = nh;
  request.fam = fam;
  return request;
endfunction

static function automatic command_request_t acl_request(bit [7:0] opcode, int tuple,
                                                        acl_key_t key, acl_mask_t mask,
                                                        bit [15:0] prio, bit [15:0] rule,
                                                        bit [3:0] action);
  command_request_t request;
  request = '0;
  request.opcode = opcode;
  request.tuple = tuple;
  request.key = key;
  request.mask = mask;
  request.prio = prio;
  request.rule = rule;
  request.action = action;
  return request;
endfunction

static function automatic void post_raw(bit [127:0] beats[$]);
  command_request_t request;
  request = '0;
  request.beats = beats.size();
  foreach (beats[i]) raw_beats.push_back(beats[i]);
  post_command(request);
endfunction

// AXI4-Lite timing, strobes, unaligned addresses and the counter clear
static task automatic test_axil_timing();
  bit [31:0] data;
  bit [31:0] control;
  bit [1:0] resp;
  longint address_clock;
  longint valid_clock;
  longint accept_clock;
  bit [11:0] unlisted[$];

  start();
  port_watch_start();

  // Occupancy after reset
  for (int bank = 0; bank <= RESULT_BANK; bank++) begin
    read_quiet(REG_FREE_WORDS + 12'(4 * bank), data);
    check_equal($sformatf("FREE_WORDS[%0d] after reset", bank), data,
                (bank == RESULT_BANK) ? RESULT_SLOTS : NODE_BANK_WORDS[bank]);
    read_quiet(REG_LARGEST_CLASS + 12'(4 * bank), data);
    check_equal($sformatf("LARGEST_CLASS[%0d] after reset", bank), data, PAGE_GRANULES);
  end
  unlisted = {
    12'h048, 12'h06C, 12'h0F0, 12'h148, 12'h17C, 12'h1C4, 12'h1C8, 12'h1FC, 12'h200, 12'h800
  };
  foreach (unlisted[i]) begin
    read_quiet(unlisted[i], data);
    check_equal($sformatf("unlisted 0x%03h", unlisted[i]), data, 0);
  end

  // Write and read of CONTROL meeting in one clock
  control = 0;
  for (int round = 0; round < 16; round++) begin
    bit [31:0] value;
    bit [1:0] write_resp;
    int read_delay;
    longint write_clock;
    longint write_valid;
    value = 32'($urandom_range(15));
    read_delay = (round < 8) ? 0 : $urandom_range(3);
    fork
      timed_write(REG_CONTROL, value, 4'hF, round % 3, round % 2, 0, write_resp, write_clock,
                  write_valid);
      begin
        repeat (read_delay) @(posedge brl_tb.clk);
        timed_read(REG_CONTROL, round % 4, data, resp, address_clock, valid_clock);
      end
    join
    if (write_resp != 2'b00) fail($sformatf("CONTROL write answered %0d", write_resp));
    if (resp != 2'b00) fail($sformatf("CONTROL read answered %0d", resp));
    if (data != control && data != value)
      fail($sformatf(
           "CONTROL read beside a write gave 0x%08h, neither the old 0x%08h nor the new 0x%08h",
           data,
           control,
           value
           ));
    control_written(value, 4'hF);
    control = value;
  end

  // Responses held off for a long time
  for (int round = 0; round < 2; round++) begin
    bit [31:0] value;
    bit [1:0] write_resp;
    longint write_clock;
    longint write_valid;
    value = 32'(round + 6);
    fork
      timed_write(REG_CONTROL, value, 4'hF, 0, 0, 200, write_resp, write_clock, write_valid);
      begin
        repeat (5) @(posedge brl_tb.clk);
        timed_read(round ? REG_CONTROL : REG_ID, 150, data, resp, address_clock, valid_clock);
      end
    join
    if (write_resp != 2'b00) fail($sformatf("CONTROL write with bready held low answered %0d",
                                            write_resp));
    if (round == 0) check_equal("ID read beside a held write", data, ID_VALUE);
    else if (data != control && data != value)
      fail($sformatf("CONTROL read beside a held write gave 0x%08h", data));
    control_written(value, 4'hF);
    control = value;
  end
  read_quiet(REG_CONTROL, data);
  check_equal("CONTROL after the held writes", data, control);

  // Address and data far apart, with a read in the gap
  for (int round = 0; round < 2; round++) begin
    bit [31:0] value;
    bit [1:0] write_resp;
    longint write_clock;
    longint write_valid;
    value = 32'(round + 9);
    fork
      timed_write(REG_CONTROL, value, 4'hF, round ? 40 : 0, round ? 0 : 40, 3, write_resp,
                  write_clock, write_valid);
      begin
        repeat (10) @(posedge brl_tb.clk);
        timed_read(REG_CONTROL, 0, data, resp, address_clock, valid_clock);
      end
    join
    if (write_resp != 2'b00) fail("CONTROL write with split address and data not OKAY");
    if (data != control && data != value)
      fail($sformatf("CONTROL read between address and data gave 0x%08h", data));
    control_written(value, 4'hF);
    control = value;
  end

  // A long read of a counter that moves while the response waits
  brl_tb.u_lookup.load_percent = 100;
  for (int i = 0; i < 300; i++) void'(brl_tb.u_lookup.post(random_v4_key()));
  repeat (40) @(posedge brl_tb.clk);
  timed_read(REG_LOOKUPS, 200, data, resp, address_clock, valid_clock);
  check_read(REG_LOOKUPS, data, address_clock, valid_clock);
  drain();

  // Strobes on CONTROL. Byte 1 carries the clear, so a write without it keeps the counters.
  timed_write(REG_CONTROL, 32'h0000_01F3, 4'h1, 0, 0, 0, resp, accept_clock, valid_clock);
  check_equal("CONTROL byte 0 write", resp, 2'b00);
  control_written(32'h0000_01F3, 4'h1);
  read_quiet(REG_CONTROL, data);
  check_equal("CONTROL after a byte-0 write with bit 8 set", data, 32'h3);
  read_quiet(REG_LOOKUPS, data);
  check_equal("LOOKUPS after a byte-0 write with bit 8 set", data, brl_tb.u_sb.lookups_accepted);
  timed_write(REG_CONTROL, 32'hFFFF_FFFF, 4'hC, 0, 0, 0, resp, accept_clock, valid_clock);
  check_equal("CONTROL upper-byte write", resp, 2'b00);
  read_quiet(REG_CONTROL, data);
  check_equal("CONTROL after an upper-byte write", data, 32'h3);
  timed_write(REG_CONTROL, 32'hFFFF_FFFF, 4'h0, 0, 0, 0, resp, accept_clock, valid_clock);
  check_equal("CONTROL empty-strobe write", resp, 2'b00);
  read_quiet(REG_LOOKUPS, data);
  check_equal("LOOKUPS after an empty-strobe write", data, brl_tb.u_sb.lookups_accepted);
  timed_write(REG_CONTROL, 32'hFFFF_FEFF, 4'hF, 0, 0, 0, resp, accept_clock, valid_clock);
  control_written(32'hFFFF_FEFF, 4'hF);
  read_quiet(REG_CONTROL, data);
  check_equal("CONTROL after all ones but bit 8", data, 32'hF);
  read_quiet(REG_LOOKUPS, data);
  check_equal("LOOKUPS after all ones but bit 8", data, brl_tb.u_sb.lookups_accepted);
  timed_write(REG_ID, 32'h0, 4'h0, 0, 0, 0, resp, accept_clock, valid_clock);
  check_equal("ID empty-strobe write", resp, 2'b10);
  timed_write(REG_LOOKUPS, 32'h0, 4'hF, 0, 0, 0, resp, accept_clock, valid_clock);
  check_equal("LOOKUPS write", resp, 2'b10);
  read_quiet(REG_LOOKUPS, data);
  check_equal("LOOKUPS after a refused write", data, brl_tb.u_sb.lookups_accepted);

  // Unaligned addresses. Reads answer OKAY with zero or the aligned register. A write inside
  // CONTROL either acts as a CONTROL write or is refused and changes nothing.
  unlisted = {12'h001, 12'h002, 12'h003, 12'h00A, 12'h015, 12'h017, 12'h021, 12'h103};
  foreach (unlisted[i]) begin
    bit [31:0] aligned;
    read_quiet(unlisted[i] & 12'hFFC, aligned);
    read_quiet(unlisted[i], data);
    $display("axil_timing: read of 0x%03h gave 0x%08h, 0x%03h holds 0x%08h", unlisted[i], data,
             unlisted[i] & 12'hFFC, aligned);
    if (data != 0 && data != aligned)
      fail($sformatf(
           "unaligned read of 0x%03h gave 0x%08h, neither zero nor 0x%08h",
           unlisted[i],
           data,
           aligned
           ));
  end
  read_quiet(REG_CONTROL, control);
  for (int offset = 1; offset < 4; offset++) begin
    bit [31:0] value;
    value = 32'(offset + 2);
    timed_write(REG_CONTROL + 12'(offset), value, 4'h1, 0, 0, 0, resp, accept_clock, valid_clock);
    read_quiet(REG_CONTROL, data);
    $display("axil_timing: write of 0x%03h answered %0d", REG_CONTROL + 12'(offset), resp);
    if (resp == 2'b00) begin
      if (data != value)
        fail($sformatf("write of 0x%03h answered OKAY and CONTROL reads 0x%08h",
                       REG_CONTROL + 12'(offset), data));
      control_written(value, 4'h1);
      control = value;
    end else if (resp == 2'b10) begin
      if (data != control)
        fail($sformatf("write of 0x%03h answered SLVERR and changed CONTROL to 0x%08h",
                       REG_CONTROL + 12'(offset), data));
    end else begin
      fail($sformatf("write of 0x%03h answered %0d", REG_CONTROL + 12'(offset), resp));
    end
  end

  // LAST_ERROR outlives a counter clear
  route_del(.vrf(3), .pfx(v4(10, 3, 0, 0)), .len(16));
  wait_commands();
  reg_expect(REG_LAST_ERROR, {4'b0, last_error}, "LAST_ERROR before a clear");
  reg_write(REG_CONTROL, 32'h0000_0100, 4'h2);
  reg_expect(REG_LAST_ERROR, {4'b0, last_error}, "LAST_ERROR after a clear");
  reg_expect(REG_CPL_NOTFOUND, 0, "CPL_NOTFOUND after a clear");
  if (last_error == 0) fail("no error for LAST_ERROR to keep");

  port_watch = 1'b0;
endtask

// A lookup and a completion in one clock, swept across a counter clear. The clear has one clock,
// so both must fall on the same side of it.
static task automatic test_counter_clear_edge();
  bit [31:0] lookups;
  bit [31:0] notfound;
  bit [1:0] resp;
  longint accept_clock;
  longint valid_clock;
  int offsets[$];
  int lookups_counted[$];
  int completions_counted[$];
  string line;

  start();
  port_watch_start();
  brl_tb.u_lookup.load_percent = 100;
  brl_tb.u_lookup.res_ready_percent = 100;
  brl_tb.u_cmd.gap_max = 0;
  for (int trial = 0; trial < 16; trial++) begin
    int lead;
    int lag;
    longint event_clock;

    // One not-found completion waiting
    brl_tb.u_cmd.cpl_ready_percent = 0;
    route_del(.vrf(3), .pfx(v4(10, 3, 0, 0)), .len(16));
    repeat (400) @(posedge brl_tb.clk);
    if (!brl_tb.cpl_tvalid) fail("no completion waiting for the clear");

    // Clear written lead clocks in, completion and lookup taken together lag clocks in
    lead = (trial < 6) ? 6 - trial : 0;
    lag  = (trial < 6) ? 0 : trial - 6;
    fork
      begin
        repeat (lead) @(posedge brl_tb.clk);
        timed_write(REG_CONTROL, 32'h0000_0100, 4'h2, 0, 0, 0, resp, accept_clock, valid_clock);
      end
      begin
        repeat (lag) @(posedge brl_tb.clk);
        #(PORT_SKEW);
        brl_tb.u_cmd.cpl_ready_percent = 100;
        @(posedge brl_tb.clk);
        #(PORT_SKEW);
        brl_tb.u_cmd.cpl_ready_percent = 0;
        void'(brl_tb.u_lookup.post(random_v4_key()));
      end
    join
    check_equal("CONTROL clear response", resp, 2'b00);
    control_written(32'h0000_0100, 4'h2);
    wait_commands();
    drain();
    if (port_last_cpl != port_last_accept)
      fail($sformatf("completion in clock %0d and lookup in clock %0d, not one clock",
                     port_last_cpl, port_last_accept));
    event_clock = port_last_cpl;
    read_quiet(REG_LOOKUPS, lookups);
    read_quiet(REG_CPL_NOTFOUND, notfound);
    offsets.push_back(int'(event_clock - accept_clock));
    lookups_counted.push_back(int'(lookups));
    completions_counted.push_back(int'(notfound));

    if (lookups > 1 || notfound > 1)
      fail($sformatf("LOOKUPS %0d and CPL_NOTFOUND %0d after a clear and one event each", lookups,
                     notfound));
    // The clear takes effect in the clock after the write is accepted
    if (event_clock <= accept_clock + 1 && (lookups != 0 || notfound != 0))
      fail($sformatf("events %0d clocks after the clear write was accepted were counted",
                     event_clock - accept_clock));
    if (event_clock > accept_clock + 1 && (lookups != 1 || notfound != 1))
      fail($sformatf("events %0d clocks after the clear write was accepted were not counted",
                     event_clock - accept_clock));
    if (lookups != notfound)
      fail($sformatf(
           "lookup and completion in one clock, %0d after the clear write was accepted: LOOKUPS %0d, CPL_NOTFOUND %0d",
           event_clock - accept_clock,
           lookups,
           notfound
           ));
  end

  // Once counted, every later offset is counted too
  foreach (offsets[i])
  foreach (offsets[j])
  if (offsets[i] < offsets[j] &&
      (lookups_counted[i] > lookups_counted[j] || completions_counted[i] > completions_counted[j]))
    fail($sformatf("events %0d clocks from the clear counted, events at %0d not", offsets[i],
                   offsets[j]));
  line = "";
  foreach (offsets[i])
  line = {line, $sformatf(" %0d:%0d/%0d", offsets[i], lookups_counted[i], completions_counted[i])};
  $display("counter_clear_edge: clock from the clear write, LOOKUPS/CPL_NOTFOUND:%s", line);
  port_watch = 1'b0;
endtask

// A bad packet swept across a counter clear. It counts in the first clock after its last beat
// with cmd_tready high, so a last beat in the clear's own clock is still counted.
static task automatic test_malformed_clear_edge();
  bit [31:0] malformed;
  bit [31:0] invalid;
  bit [1:0] resp;
  bit [127:0] beats[$];
  longint accept_clock;
  longint valid_clock;
  longint clear_clock;
  int beat_offsets[$];
  int counted[$];
  bit seen_before;
  bit seen_same;
  bit seen_after;
  string line;

  start();
  port_watch_start();
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  seen_before = 1'b0;
  seen_same = 1'b0;
  seen_after = 1'b0;
  for (int trial = 0; trial < 16; trial++) begin
    int lead;
    int lag;
    longint beat_clock;
    longint event_clock;
    bit expected;

    // Clear written lead clocks in, one-beat packet with a bad opcode lag clocks in
    lead = (trial < 8) ? 8 - trial : 0;
    lag = (trial < 8) ? 0 : trial - 8;
    beats.delete();
    beats.push_back({120'($urandom()), 8'hC3});
    fork
      begin
        repeat (lead) @(posedge brl_tb.clk);
        timed_write(REG_CONTROL, 32'h0000_0100, 4'h2, 0, 0, 0, resp, accept_clock, valid_clock);
      end
      begin
        repeat (lag) @(posedge brl_tb.clk);
        #(PORT_SKEW);
        send_raw(beats);
      end
    join
    check_equal("CONTROL clear response", resp, 2'b00);
    control_written(32'h0000_0100, 4'h2);
    wait_commands();
    repeat (4) @(posedge brl_tb.clk);
    clear_clock = accept_clock + 1;
    beat_clock = port_last_malformed_beat;
    event_clock = port_last_malformed_event;
    if (beat_clock < 0 || event_clock <= beat_clock) begin
      fail("no bad packet seen at the command port");
      continue;
    end
    read_quiet(REG_MALFORMED, malformed);
    read_quiet(REG_CPL_INVALID, invalid);
    beat_offsets.push_back(int'(beat_clock - clear_clock));
    counted.push_back(int'(malformed));

    expected = event_clock > clear_clock;
    if (malformed != 32'(expected))
      fail($sformatf(
           "bad packet with its last beat %0d clocks from the clear, counted in clock %0d: MALFORMED %0d",
           beat_clock - clear_clock,
           event_clock - clear_clock,
           malformed
           ));
    expected = port_last_cpl > clear_clock;
    if (invalid != 32'(expected))
      fail($sformatf("invalid completion %0d clocks from the clear: CPL_INVALID %0d",
                     port_last_cpl - clear_clock, invalid));
    if (beat_clock < clear_clock) seen_before = 1'b1;
    if (beat_clock == clear_clock) seen_same = 1'b1;
    if (beat_clock > clear_clock) seen_after = 1'b1;
  end
  if (!seen_before || !seen_same || !seen_after)
    fail($sformatf("sweep missed a side of the clear: before %0d, same clock %0d, after %0d",
                   seen_before, seen_same, seen_after));
  line = "";
  foreach (beat_offsets[i]) line = {line, $sformatf(" %0d:%0d", beat_offsets[i], counted[i])};
  $display("malformed_clear_edge: last beat from the clear clock, MALFORMED:%s", line);
  port_watch = 1'b0;
endtask

// Registers read over and over while commands complete and lookups run
static task automatic check_read(input bit [11:0] addr, input bit [31:0] data,
                                 input longint address_clock, input longint valid_clock);
  port_counts_t previous;
  port_counts_t exact;
  previous = counts_at(address_clock - 1);
  exact = counts_at(address_clock);
  case (addr)
    REG_ID: check_equal("ID under traffic", data, ID_VALUE);
    REG_VERSION: check_equal("VERSION under traffic", data, VERSION_VALUE);
    REG_STATUS: begin
      bit version_seen[2];
      version_seen = '{1'b0, 1'b0};
      for (longint clock = address_clock - 1; clock <= valid_clock; clock++) begin
        port_counts_t counts;
        counts = counts_at(clock);
        version_seen[counts.version] = 1'b1;
        if (counts.version_either) version_seen[!counts.version] = 1'b1;
      end
      if (!data[0]) fail("STATUS init done low under traffic");
      if (!version_seen[data[3]])
        fail($sformatf("STATUS active version %0d with no commit in flight to give it", data[3]));
    end
    REG_CONTROL: check_equal("CONTROL under traffic", data, 32'h9);
    REG_CPL_OK, REG_CPL_FULL, REG_CPL_NOTFOUND, REG_CPL_DUPLICATE, REG_CPL_INVALID: begin
      int index;
      int expected;
      index = (addr - REG_CPL_OK) / 4;
      expected = (index == 0) ? exact.cpl_ok : (index == 1) ? exact.cpl_full :
          (index == 2) ? exact.cpl_notfound : (index == 3) ? exact.cpl_duplicate :
          exact.cpl_invalid;
      if (data != expected)
        fail($sformatf(
             "0x%03h read %0d, %0d completions up to the address clock %0d",
             addr,
             data,
             expected,
             address_clock
             ));
    end
    REG_MALFORMED:
    if (data != exact.malformed_counted)
      fail($sformatf(
           "MALFORMED read %0d, %0d bad packets counted up to the address clock %0d",
           data,
           exact.malformed_counted,
           address_clock
           ));
    REG_LOOKUPS:
    if (data != previous.lookups)
      fail($sformatf(
           "LOOKUPS read %0d, %0d lookups accepted up to the clock before the address clock %0d",
           data,
           previous.lookups,
           address_clock
           ));
    REG_ROUTES_V4, REG_ROUTES_V6, REG_HOST_ROUTES: begin
      int least;
      int most;
      least = 1 << 30;
      most  = 0;
      for (longint clock = address_clock - 1; clock <= valid_clock; clock++) begin
        port_counts_t counts;
        counts = counts_at(clock);
        if (addr == REG_ROUTES_V4) begin
          if (counts.v4_low < least) least = counts.v4_low;
          if (counts.v4_high > most) most = counts.v4_high;
        end else if (addr == REG_ROUTES_V6) begin
          if (counts.v6_low < least) least = counts.v6_low;
          if (counts.v6_high > most) most = counts.v6_high;
        end else begin
          if (counts.host_low < least) least = counts.host_low;
          if (counts.host_high > most) most = counts.host_high;
        end
      end
      if (int'(data) < least || int'(data) > most)
        fail($sformatf("0x%03h read %0d outside %0d to %0d", addr, data, least, most));
    end
    REG_LAST_ERROR:
    if (data != exact.last_error)
      fail($sformatf("LAST_ERROR read 0x%08h, 0x%08h at the address clock %0d", data,
                     exact.last_error, address_clock));
    default: begin
      if (addr >= REG_FREE_WORDS && addr <= REG_FREE_WORDS + 12'h40) begin
        int bank;
        int depth;
        int reserve;
        bank = (addr - REG_FREE_WORDS) / 4;
        depth = (bank == RESULT_BANK) ? RESULT_SLOTS : NODE_BANK_WORDS[bank];
        reserve = (bank == RESULT_BANK) ? RESULT_RESERVE : NODE_RESERVE;
        if (int'(data) < reserve || int'(data) > depth)
          fail($sformatf("FREE_WORDS[%0d] read %0d, outside %0d to %0d", bank, data, reserve,
                         depth));
      end else if (addr >= REG_LARGEST_CLASS && addr <= REG_LARGEST_CLASS + 12'h40) begin
        if (data > PAGE_GRANULES) fail($sformatf("LARGEST_CLASS 0x%03h read %0d", addr, data));
      end else if (addr != REG_BUILD0 && addr != REG_BUILD1 && addr != REG_WALKS &&
                   addr != REG_BUBBLES && addr != REG_ACL_V0 && addr != REG_ACL_V1) begin
        check_equal($sformatf("unlisted 0x%03h under traffic", addr), data, 0);
      end
    end
  endcase
endtask

static task automatic register_reader(input bit [11:0] addrs[$]);
  bit [31:0] walks;
  bit [31:0] bubbles;
  walks   = 0;
  bubbles = 0;
  while (!stream_stop) begin
    bit [11:0] addr;
    bit [31:0] data;
    bit [1:0] resp;
    longint address_clock;
    longint valid_clock;
    addr = addrs[$urandom_range(addrs.size() - 1)];
    timed_read(addr, ($urandom_range(3) == 0) ? $urandom_range(40) : 0, data, resp, address_clock,
               valid_clock);
    if (resp != 2'b00) fail($sformatf("read of 0x%03h under traffic answered %0d", addr, resp));
    check_read(addr, data, address_clock, valid_clock);
    if (addr == REG_WALKS) begin
      if (data < walks) fail($sformatf("WALKS went back from %0d to %0d", walks, data));
      walks = data;
    end
    if (addr == REG_BUBBLES) begin
      if (data < bubbles) fail($sformatf("BUBBLES went back from %0d to %0d", bubbles, data));
      bubbles = data;
    end
    repeat ($urandom_range(3)) @(posedge brl_tb.clk);
  end
endtask

static task automatic test_reg_reads_busy();
  bit [11:0] addrs[$];
  acl_mask_t mask;
  acl_key_t routes[$];
  int lengths[$];
  acl_key_t rules[$];
  int commands;
  bit [127:0] beats[$];

  start();
  reg_write(REG_CONTROL, 32'h9);
  port_watch_start();
  addrs = {
    REG_ID,
    REG_VERSION,
    REG_STATUS,
    REG_CONTROL,
    REG_LOOKUPS,
    REG_WALKS,
    REG_BUBBLES,
    REG_MALFORMED,
    REG_CPL_OK,
    REG_CPL_FULL,
    REG_CPL_NOTFOUND,
    REG_CPL_DUPLICATE,
    REG_CPL_INVALID,
    REG_ROUTES_V4,
    REG_ROUTES_V6,
    REG_HOST_ROUTES,
    REG_LAST_ERROR,
    REG_FREE_WORDS,
    REG_FREE_WORDS + 12'h14,
    REG_FREE_WORDS + 12'h40,
    REG_LARGEST_CLASS + 12'h14,
    REG_LARGEST_CLASS + 12'h40,
    12'h068,
    12'h144
  };
  commands = LARGE_BUILD ? 300 : 500;
  void'($value$plusargs("COMMANDS=%d", commands));
  mask = make_mask(1, 24, 24, 0, 16, 1, 0);
  brl_tb.u_cmd.gap_max = 1;
  brl_tb.u_cmd.cpl_ready_percent = 60;
  brl_tb.u_lookup.load_percent = 90;
  brl_tb.u_lookup.res_ready_percent = 80;
  stream_stop = 1'b0;
  fork
    lookup_stream();
    register_reader(addrs);
  join_none

  // Every completion code but table full, and malformed packets, in a random mix
  for (int i = 0; i < commands; i++) begin
    int pick;
    acl_key_t key;
    int len;
    pick = $urandom_range(99);
    key  = random_v4_key();
    if (pick < 30 || routes.size() == 0) begin
      key.fam = 1'($urandom_range(2) == 0);
      len = realistic_len(key.fam);
      if (key.fam) key.dst = {16'h2001, 16'($urandom_range(7)), 96'($urandom())};
      route_add(.vrf(key.vrf), .pfx(key.dst), .len(len), .nh(20'($urandom())), .fam(key.fam));
      routes.push_back(key);
      lengths.push_back(len);
    end else if (pick < 45) begin
      int index;
      index = $urandom_range(routes.size() - 1);
      route_del(.vrf(routes[index].vrf), .pfx(routes[index].dst), .len(lengths[index]),
                .fam(routes[index].fam));
      routes.delete(index);
      lengths.delete(index);
    end else if (pick < 52) begin
      int index;
      index = $urandom_range(routes.size() - 1);
      route_add(.vrf(routes[index].vrf), .pfx(routes[index].dst), .len(lengths[index]),
                .nh(20'h1), .fam(routes[index].fam));
    end else if (pick < 58) begin
      route_del(.vrf(key.vrf), .pfx(key.dst), .len(31));
    end else if (pick < 75) begin
      acl_stage(.tuple(2), .key(key), .mask(mask), .prio(16'($urandom())), .rule(16'(i)),
                .action(4'($urandom())));
      rules.push_back(key);
    end else if (pick < 80 && rules.size() != 0) begin
      acl_stage_del(.tuple(2), .key(rules[0]), .mask(mask));
      void'(rules.pop_front());
    end else if (pick < 85) begin
      acl_commit();
    end else if (pick < 92) begin
      good_beats(beats, 8'($urandom_range(1, 5)), 16'(16'h6000 + i));
      if ($urandom_range(1) == 0) beats.push_back({4{$urandom()}});
      else if (beats.size() > 1) void'(beats.pop_back());
      else beats[0][7:0] = 8'hC3;
      send_raw(beats);
    end else begin
      route_add(.vrf(key.vrf), .pfx(key.dst), .len(33 + $urandom_range(90)), .nh(1));
    end
    if (acl_probes.size() > 256) void'(acl_probes.pop_front());
  end
  wait_commands();
  stream_stop = 1'b1;
  repeat (100) @(posedge brl_tb.clk);
  drain();
  port_watch = 1'b0;

  // Settled values
  check_route_counts();
  reg_expect(REG_CPL_OK, status_count[ST_OK], "CPL_OK");
  reg_expect(REG_CPL_NOTFOUND, status_count[ST_NOT_FOUND], "CPL_NOTFOUND");
  reg_expect(REG_CPL_DUPLICATE, status_count[ST_DUPLICATE], "CPL_DUPLICATE");
  reg_expect(REG_CPL_INVALID, status_count[ST_INVALID], "CPL_INVALID");
  reg_expect(REG_MALFORMED, malformed_count, "MALFORMED");
  reg_expect(REG_LAST_ERROR, {4'b0, last_error}, "LAST_ERROR");
  check_acl_counts();
  $display("reg_reads_busy: %0d commands, status counts %0d %0d %0d %0d %0d", commands,
           status_count[0], status_count[1], status_count[2], status_count[3], status_count[4]);
endtask

// Completions held off until the command port stalls, then released
static task automatic test_cpl_backlog();
  acl_mask_t mask;
  acl_key_t routes[$];
  int lengths[$];
  int commands;
  int accepted_at_stall;
  longint stall_clock;
  bit [127:0] beats[$];

  start();
  port_watch_start();
  port_keep_counts = 1'b0;
  commands = 600;
  void'($value$plusargs("COMMANDS=%d", commands));
  mask = make_mask(0, 16, 32, 0, 0, 1, 0);
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 0;
  brl_tb.u_lookup.load_percent = 80;
  brl_tb.u_lookup.res_ready_percent = 90;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none

  // Commands back to back with no completion taken
  for (int i = 0; i < commands; i++) begin
    acl_key_t key;
    int len;
    key = random_v4_key();
    case (i % 12)
      0, 3, 6, 9: begin
        len = realistic_len(V4);
        post_command(route_request(OP_ROUTE_ADD, key.vrf, key.dst, len, 20'(i), V4));
        add_route_probe(key.vrf, V4, key.dst, len);
        routes.push_back(key);
        lengths.push_back(len);
      end
      1, 7: begin
        post_command(acl_request(OP_ACL_ADD, 3, key, mask, 16'($urandom()), 16'(i), 4'(i)));
        acl_probes.push_back(key);
      end
      2: post_command(acl_request(OP_ACL_COMMIT, 0, key, mask, 0, 0, 0));
      4:
      if (routes.size() > 4) begin
        post_command(route_request(OP_ROUTE_DEL, routes[0].vrf, routes[0].dst, lengths[0], 0, V4));
        void'(routes.pop_front());
        void'(lengths.pop_front());
      end
      5: begin
        good_beats(beats, OP_ACL_ADD, 16'(16'h7000 + i));
        void'(beats.pop_back());
        post_raw(beats);
      end
      8: post_command(route_request(OP_ROUTE_ADD, key.vrf, key.dst, 40, 20'(i), V4));
      10:
      if (routes.size() != 0)
        post_command(route_request(OP_ROUTE_ADD, routes[$].vrf, routes[$].dst, lengths[$],
                                   20'(i), V4));
      default: post_command(route_request(OP_ROUTE_DEL, key.vrf, key.dst, 32, 0, V4));
    endcase
  end

  // Wait for the stall: no beat taken for a long time with beats still waiting
  while (!(command_requests.size() != 0 && port_clock - port_last_cmd_beat > 3000) &&
         command_requests.size() != 0)
    @(posedge brl_tb.clk);
  stall_clock = port_clock;
  accepted_at_stall = brl_tb.u_sb.accepted_seq;
  if (brl_tb.u_sb.completed_seq != 0) fail("a completion left with cpl_tready low");
  if (command_requests.size() == 0)
    $display("cpl_backlog: all %0d commands accepted with no completion taken, no stall",
             accepted_at_stall);
  else
    $display("cpl_backlog: command port stalled after %0d commands with no completion taken",
             accepted_at_stall);

  // One completion at a time, then a trickle, then all
  for (int i = 0; i < 8; i++) begin
    int done;
    done = brl_tb.u_sb.completed_seq;
    @(posedge brl_tb.clk);
    #(PORT_SKEW);
    brl_tb.u_cmd.cpl_ready_percent = 100;
    @(posedge brl_tb.clk);
    #(PORT_SKEW);
    brl_tb.u_cmd.cpl_ready_percent = 0;
    repeat (200) @(posedge brl_tb.clk);
    if (brl_tb.u_sb.completed_seq != done + 1)
      fail($sformatf("one clock of cpl_tready took %0d completions",
                     brl_tb.u_sb.completed_seq - done));
  end
  brl_tb.u_cmd.cpl_ready_percent = 3;
  repeat (3000) @(posedge brl_tb.clk);
  brl_tb.u_cmd.cpl_ready_percent = 100;
  wait_commands();
  stream_stop = 1'b1;
  drain();
  port_watch = 1'b0;
  $display("cpl_backlog: %0d commands completed in order, %0d accepted before the stall",
           last_seq(), accepted_at_stall);
  check_route_counts();
  reg_expect(REG_CPL_OK, status_count[ST_OK], "CPL_OK");
  reg_expect(REG_CPL_INVALID, status_count[ST_INVALID], "CPL_INVALID");
  reg_expect(REG_CPL_NOTFOUND, status_count[ST_NOT_FOUND], "CPL_NOTFOUND");
  reg_expect(REG_CPL_DUPLICATE, status_count[ST_DUPLICATE], "CPL_DUPLICATE");
  reg_expect(REG_MALFORMED, malformed_count, "MALFORMED");
  check_acl_counts();
endtask

// Packets far longer or shorter than their opcode, whose extra beats look like commands
static task automatic test_cmd_long_packets();
  int index;
  int lengths[$];
  bit [7:0] opcodes[$];
  bit [127:0] beats[$];
  bit [127:0] decoy[$];

  start();
  port_watch_start();
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_lookup.load_percent = 50;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none
  index = 0;
  opcodes = {OP_ROUTE_ADD, OP_ACL_ADD, OP_ACL_COMMIT, OP_ROUTE_DEL, 8'h00, 8'hFE};
  lengths = {3, 5, 6, 9, 10, 17, 18, 33, 34, 65, 66, 129, 130, 255, 256, 257, 258, 260};
  foreach (opcodes[o]) begin
    foreach (lengths[l]) begin
      if (opcodes[o] != OP_ROUTE_ADD && l % 3 != 0 && lengths[l] < 250) continue;
      good_beats(beats, opcodes[o], 16'(16'h8000 + 64 * o + l));
      while (beats.size() < lengths[l]) begin
        build_route(decoy, OP_ROUTE_ADD, 16'(16'h9000 + beats.size()), 30, V4, 24,
                    v4(10, 99, 8'(beats.size()), 0), 20'h00999);
        beats.push_back(decoy[beats.size()%2]);
      end
      send_raw(beats);
      if (l % 4 == 3) good_command_works(index++);
    end
    good_command_works(index++);
  end

  // Short packets back to back, then every good opcode right behind a long bad one
  for (int i = 0; i < 8; i++) begin
    good_beats(beats, (i % 2) ? OP_ACL_ADD : OP_ACL_DEL, 16'(16'hA000 + i));
    repeat (1 + i % 3) void'(beats.pop_back());
    send_raw(beats);
  end
  good_command_works(index++);
  for (int i = 0; i < 5; i++) begin
    good_beats(beats, OP_ROUTE_DEL, 16'(16'hB000 + i));
    repeat (100) beats.push_back({4{$urandom()}});
    send_raw(beats);
    good_beats(beats, 8'(i + 1), 16'(16'hB100 + i));
    send_raw(beats);
  end
  good_command_works(index++);
  expect_route(30, V4, v4(10, 99, 4, 1), 0, 0, 0);
  wait_commands();
  stream_stop = 1'b1;
  drain();
  port_watch = 1'b0;
  reg_expect(REG_MALFORMED, malformed_count, "MALFORMED");
  reg_expect(REG_CPL_INVALID, status_count[ST_INVALID], "CPL_INVALID");
  reg_expect(REG_CPL_OK, status_count[ST_OK], "CPL_OK");
  check_equal("malformed packets sent and counted by the model", port_malformed_sent,
              malformed_count);
  $display("cmd_long_packets: %0d malformed packets, %0d commands", malformed_count, last_seq());
endtask

// Pulses res_ready high for exactly one clock
static task automatic result_pulse();
  @(posedge brl_tb.clk);
  #(PORT_SKEW);
  brl_tb.u_lookup.res_ready_percent = 100;
  @(posedge brl_tb.clk);
  #(PORT_SKEW);
  brl_tb.u_lookup.res_ready_percent = 0;
endtask

static task automatic hold_until_stalled(input string what, output int capacity);
  brl_tb.u_lookup.res_ready_percent = 0;
  while (port_ready_low_run < 300) begin
    if (brl_tb.u_lookup.pending.size() < 50) void'(brl_tb.u_lookup.post(random_v4_key()));
    @(posedge brl_tb.clk);
  end
  capacity = port_outstanding;
  $display("%s: %0d results held", what, capacity);
endtask

static task automatic test_result_credits();
  bit [15:0] tags[$];
  int capacity;
  int again;

  start();
  route_add(.vrf(0), .pfx('0), .len(0), .nh(20'h0));
  route_add(.vrf(0), .pfx(v4(10, 0, 0, 0)), .len(8), .nh(20'hFFFFF));
  wait_engines_idle();
  port_watch_start();
  tags = {16'h0000, 16'hFFFF, 16'h8000, 16'h7FFF, 16'h0001, 16'hFFFE, 16'h0000, 16'h0000};

  // Intake never drops with the result port free and no update work
  brl_tb.u_lookup.load_percent = 50;
  brl_tb.u_lookup.res_ready_percent = 100;
  repeat (3) @(posedge brl_tb.clk);
  port_expect_ready = 1'b1;
  for (int i = 0; i < 1500; i++) begin
    acl_key_t key;
    key = random_v4_key();
    key.vrf = 12'($urandom_range(1));
    void'(brl_tb.u_lookup.post(key, tags[i%tags.size()]));
  end
  while (brl_tb.u_lookup.pending.size() != 0) @(posedge brl_tb.clk);
  port_expect_ready = 1'b0;
  drain();

  // Result port held off until intake stops
  brl_tb.u_lookup.load_percent = 100;
  hold_until_stalled("result port held off", capacity);
  if (capacity < LOOKUP_LATENCY)
    fail($sformatf("only %0d lookups outstanding, one per clock needs %0d", capacity,
                   LOOKUP_LATENCY));
  if (port_outstanding_max != capacity)
    fail($sformatf("%0d lookups were outstanding at one time, %0d at the stall",
                   port_outstanding_max, capacity));

  // Each result taken lets exactly one more request in
  for (int i = 0; i < 12; i++) begin
    result_pulse();
    repeat (60 + i) @(posedge brl_tb.clk);
    if (port_outstanding != capacity)
      fail($sformatf("after one result left, %0d outstanding instead of %0d", port_outstanding,
                     capacity));
  end

  // Random result backpressure with requests every clock, then held off again
  brl_tb.u_lookup.res_ready_percent = 30;
  repeat (3000) begin
    if (brl_tb.u_lookup.pending.size() < 50)
      void'(brl_tb.u_lookup.post(random_v4_key(), tags[$urandom_range(7)]));
    @(posedge brl_tb.clk);
  end
  hold_until_stalled("held off again", again);
  if (again != capacity)
    fail($sformatf("%0d results held after random backpressure, %0d at first", again, capacity));
  if (port_outstanding_max > capacity)
    fail($sformatf("%0d lookups outstanding at once, more than the %0d held", port_outstanding_max,
                   capacity));
  brl_tb.u_lookup.res_ready_percent = 100;
  drain();

  // Exact latency whenever res_ready is high in the due clock and nothing is ahead
  port_latency_rule = 1'b1;
  brl_tb.u_lookup.load_percent = 20;
  brl_tb.u_lookup.res_ready_percent = 60;
  for (int i = 0; i < 3000; i++) void'(brl_tb.u_lookup.post(random_v4_key(), tags[i%tags.size()]));
  while (brl_tb.u_lookup.pending.size() != 0) @(posedge brl_tb.clk);
  brl_tb.u_lookup.res_ready_percent = 100;
  drain();
  port_latency_rule = 1'b0;
  $display("result_credits: %0d clocks of intake checked, %0d results on exact latency checked",
           port_ready_checked, port_latency_checked);
  if (port_latency_checked < 500) fail("too few results for the latency rule");

  // Intake is free again once the results have drained
  wait_engines_idle();
  brl_tb.u_lookup.load_percent = 100;
  repeat (3) @(posedge brl_tb.clk);
  port_expect_ready = 1'b1;
  for (int i = 0; i < 500; i++) void'(brl_tb.u_lookup.post(random_v4_key()));
  while (brl_tb.u_lookup.pending.size() != 0) @(posedge brl_tb.clk);
  port_expect_ready = 1'b0;
  drain();
  port_watch = 1'b0;
endtask

// Result fields at their edges: VRF 0 and the largest VRF, next hop 0, priority 0, DSCP
static task automatic expect_error_result(input acl_key_t key, input bit [3:0] action);
  bit [15:0] tag;
  directed_tag++;
  tag = {1'b1, directed_tag[14:0]};
  brl_tb.u_sb.result_of_tag.delete(tag);
  lookup_key(key, tag);
  while (!brl_tb.u_sb.result_of_tag.exists(tag)) @(posedge brl_tb.clk);
  if (!brl_tb.u_sb.result_of_tag[tag].error || brl_tb.u_sb.result_of_tag[tag].route != '0 ||
      brl_tb.u_sb.result_of_tag[tag].acl.acl_hit || brl_tb.u_sb.result_of_tag[tag].acl.rule != 0 ||
      brl_tb.u_sb.result_of_tag[tag].acl.action != action)
    fail($sformatf("VRF %0d fam %0d out of range gave %s", key.vrf, key.fam,
                   brl_tb.u_sb.answer_text(brl_tb.u_sb.result_of_tag[tag])));
endtask

static task automatic test_lookup_fields();
  bit [127:0] v6_host;
  bit [11:0] top;
  acl_key_t key;
  acl_key_t probe;
  acl_mask_t catch_all;
  bit [11:0] far_vrfs[$];

  start();
  reg_write(REG_CONTROL, 32'hA);
  top = 12'(NUM_VRF - 1);
  v6_host = 128'h2001_0db8_0000_0001_0000_0000_0000_00F0;

  // Routes whose next hop is 0, in VRF 0 and the largest VRF
  route_add(.vrf(0), .pfx('0), .len(0), .nh(20'h00000));
  route_add(.vrf(0), .pfx('0), .len(0), .nh(20'hFFFFF), .fam(V6));
  route_add(.vrf(0), .pfx(v4(10, 0, 0, 0)), .len(8), .nh(20'h00008));
  route_add(.vrf(top), .pfx(v4(10, 1, 2, 3)), .len(32), .nh(20'h00000));
  route_add(.vrf(top), .pfx('0), .len(0), .nh(20'h00001));
  route_add(.vrf(top), .pfx(v6_host), .len(128), .nh(20'h00000), .fam(V6));
  route_add(.vrf(top), .pfx(v6_host), .len(64), .nh(20'hFFFFF), .fam(V6));
  wait_commands();
  expect_route(0, V4, random_addr(), 1, 20'h00000, 0);
  expect_route(0, V4, v4(10, 5, 5, 5), 1, 20'h00008, 8);
  expect_route(0, V6, random_addr(), 1, 20'hFFFFF, 0);
  expect_route(1, V4, v4(10, 5, 5, 5), 0, 0, 0);
  expect_route(1, V6, random_addr(), 0, 0, 0);
  expect_route(top, V4, v4(10, 1, 2, 3), 1, 20'h00000, 32);
  expect_route(top, V4, v4(10, 1, 2, 2), 1, 20'h00001, 0);
  expect_route(top, V6, v6_host, 1, 20'h00000, 128);
  expect_route(top, V6, v6_host ^ 128'h1, 1, 20'hFFFFF, 64);
  expect_route(top, V6, ~v6_host, 0, 0, 0);
  expect_route(top - 1, V4, v4(10, 1, 2, 3), 0, 0, 0);

  // Route lookups ignore DSCP
  for (int dscp = 0; dscp < 64; dscp++) begin
    lookup(.vrf(0), .fam(V4), .dst(v4(10, 1, 1, 1)), .dscp(6'(dscp)));
    lookup(.vrf(top), .fam(V6), .dst(v6_host), .dscp(6'(dscp)));
  end

  // Catch-all IPv4 rule of priority 0, rule 0 and action 0 in the last tuple
  catch_all = make_mask(0, 0, 0, 0, 0, 0, 0);
  key = random_v4_key();
  acl_stage(.tuple(NUM_TUPLES - 1), .key(key), .mask(catch_all), .prio(0), .rule(0), .action(0));
  acl_commit();
  wait_commands();
  probe = random_v4_key();
  expect_acl(probe, 1, 0, 0);
  probe.vrf = 0;
  expect_acl(probe, 1, 0, 0);
  probe.vrf = top;
  expect_acl(probe, 1, 0, 0);
  probe = make_key(0, V6, random_addr(), random_addr(), 1, 2, 3, 4);
  expect_acl(probe, 0, 0, 4'hA);

  // The IPv6 catch-all, then each family keeps to its own rule
  key = make_key(7, V6, random_addr(), random_addr(), 9, 9, 9, 9);
  acl_stage(.tuple(NUM_TUPLES - 2), .key(key), .mask(catch_all), .prio(0), .rule(16'hFFFF),
            .action(4'hF));
  acl_commit();
  wait_commands();
  expect_acl(probe, 1, 16'hFFFF, 4'hF);
  probe.vrf = top;
  expect_acl(probe, 1, 16'hFFFF, 4'hF);
  expect_acl(random_v4_key(), 1, 0, 0);

  // Out-of-range VRFs miss everything, even the catch-alls and the routes of VRF 0
  far_vrfs = {12'hFFF, 12'h800};
  if (NUM_VRF < 4096) begin
    far_vrfs.push_back(12'(NUM_VRF));
    far_vrfs.push_back(12'(2 * NUM_VRF - 1));
    far_vrfs.push_back(12'(NUM_VRF + 1));
  end
  foreach (far_vrfs[i]) begin
    if (far_vrfs[i] < NUM_VRF) continue;
    probe = random_v4_key();
    probe.vrf = far_vrfs[i];
    expect_error_result(probe, 4'hA);
    probe.fam = V6;
    probe.dst = v6_host;
    expect_error_result(probe, 4'hA);
  end
  if (NUM_VRF == 4096) $display("lookup_fields: every 12-bit VRF is in range in this build");

  // DSCP compared only where the tuple asks for it
  key = random_v4_key();
  key.dscp = 46;
  acl_stage(.tuple(1), .key(key), .mask(make_mask(0, 0, 0, 0, 0, 0, 1)), .prio(10), .rule(16'h0046),
            .action(4));
  acl_commit();
  wait_commands();
  for (int dscp = 0; dscp < 64; dscp++) begin
    probe = random_v4_key();
    probe.dscp = 6'(dscp);
    lookup_key(probe);
  end
  probe.dscp = 46;
  expect_acl(probe, 1, 16'h0046, 4);
  probe.dscp = 47;
  expect_acl(probe, 1, 0, 0);

  // Equal priorities across tuples go to the lowest tuple, however many tie
  key = make_key(5, V4, v4(172, 16, 1, 1), v4(192, 168, 2, 2), 1000, 443, 6, 0);
  for (int tuple = 2; tuple < NUM_TUPLES - 2; tuple++)
    acl_stage(.tuple(tuple), .key(key), .mask(make_mask(1, 8 + tuple, 16 + tuple, 0, 16, 1, 0)),
              .prio(500), .rule(16'(16'h0100 + tuple)), .action(4'(tuple)));
  acl_commit();
  wait_commands();
  expect_acl(key, 1, 16'h0102, 2);
  acl_stage_del(.tuple(2), .key(key), .mask(make_mask(1, 10, 18, 0, 16, 1, 0)));
  acl_commit();
  wait_commands();
  expect_acl(key, 1, 16'h0103, 3);
  acl_stage(.tuple(NUM_TUPLES - 3), .key(key), .mask(make_mask(1, 8 + NUM_TUPLES - 3,
                                                               16 + NUM_TUPLES - 3, 0, 16, 1, 0)),
            .prio(501), .rule(16'h0001), .action(1));
  expect_status(last_seq(), ST_DUPLICATE, "stage add of a staged key with a new priority");
  acl_stage(.tuple(0), .key(key), .mask(make_mask(1, 32, 32, 16, 16, 1, 1)), .prio(500),
            .rule(16'h0000), .action(9));
  acl_commit();
  wait_commands();
  expect_acl(key, 1, 16'h0000, 9);
  probe = key;
  probe.src[127:32] = '1;
  probe.dst[127:32] = {3{$urandom()}};
  expect_acl(probe, 1, 16'h0000, 9);
  probe.dscp = 1;
  expect_acl(probe, 1, 16'h0103, 3);
  probe.vrf = 6;
  expect_acl(probe, 1, 0, 0);
endtask

// Every completion code in one burst, and a node bank filled to table full
static task automatic test_cpl_all_codes();
  acl_mask_t mask;
  int rule_index;
  int fulls_before_fill;
  bit done;
  int first_seq;
  bit [127:0] beats[$];
  bit [31:0] data;

  start();
  port_watch_start();
  port_keep_counts = 1'b0;
  read_bank_sizes();
  brl_tb.u_sb.full_allowed = 1'b1;
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  brl_tb.u_lookup.load_percent = 60;
  stream_stop = 1'b0;
  fork
    lookup_stream();
  join_none

  // Tuple 0 filled until half of a group of adds answers table full
  mask = make_mask(1, 32, 32, 16, 16, 1, 1);
  rule_index = 1;
  while (rule_index < 8 * RATED_RULES_PER_TUPLE) begin
    int fulls;
    fulls = brl_tb.u_sb.full_count;
    repeat (16) begin
      acl_stage(.tuple(0), .key(random_v4_key()), .mask(mask), .prio(16'($urandom())),
                .rule(16'(rule_index)), .action(4'($urandom())));
      rule_index++;
    end
    wait_commands();
    if (brl_tb.u_sb.full_count - fulls >= 8) break;
  end
  $display("cpl_all_codes: tuple 0 took %0d adds, %0d answered table full", rule_index - 1,
           brl_tb.u_sb.full_count);
  if (brl_tb.u_sb.full_count == 0) fail("tuple 0 never answered table full");

  // One burst with the completions held, released back to back
  done = 1'b0;
  for (int attempt = 0; attempt < 8 && !done; attempt++) begin
    bit [4:0] seen;
    acl_key_t key;
    key = random_v4_key();
    wait_commands();
    brl_tb.u_cmd.cpl_ready_percent = 0;
    first_seq = last_seq() + 1;
    post_command(route_request(OP_ROUTE_ADD, 3, v4(10, 3, 8'(attempt), 0), 24, 20'h00300, V4));
    post_command(route_request(OP_ROUTE_ADD, 3, v4(10, 3, 8'(attempt), 0), 24, 20'h00301, V4));
    post_command(route_request(OP_ROUTE_DEL, 3, v4(10, 4, 8'(attempt), 0), 24, 0, V4));
    repeat (4)
    post_command(acl_request(OP_ACL_ADD, 0, random_v4_key(), mask, 16'($urandom()),
                             16'(rule_index++), 1));
    post_command(acl_request(OP_ACL_ADD, 0, key, mask, 1, 16'(rule_index++), 1));
    post_command(acl_request(OP_ACL_DEL, 0, random_v4_key(), mask, 0, 0, 0));
    post_command(route_request(OP_ROUTE_ADD, 3, v4(10, 3, 0, 0), 33, 20'h00302, V4));
    good_beats(beats, OP_ROUTE_ADD, 16'(16'hC000 + attempt));
    void'(beats.pop_back());
    post_raw(beats);
    post_command(acl_request(OP_ACL_COMMIT, 0, key, mask, 0, 0, 0));
    while (command_requests.size() != 0 && port_clock - port_last_cmd_beat < 3000)
      @(posedge brl_tb.clk);
    if (command_requests.size() != 0)
      $display("cpl_all_codes: command port stalled with %0d commands of the burst waiting",
               command_requests.size());
    repeat (2000) @(posedge brl_tb.clk);
    brl_tb.u_cmd.cpl_ready_percent = 100;
    wait_commands();
    seen = '0;
    for (int seq = first_seq; seq <= last_seq(); seq++) seen[brl_tb.u_sb.status_of_seq[seq]] = 1'b1;
    $display("cpl_all_codes: burst %0d gave status set %05b", attempt, seen);
    done = (seen == 5'b11111);
  end
  if (!done) fail("no burst held every completion code");
  reg_expect(REG_LAST_ERROR, {4'b0, last_error}, "LAST_ERROR after the burst");
  reg_expect(REG_CPL_OK, status_count[ST_OK], "CPL_OK");
  reg_expect(REG_CPL_FULL, status_count[ST_FULL], "CPL_FULL");
  reg_expect(REG_CPL_NOTFOUND, status_count[ST_NOT_FOUND], "CPL_NOTFOUND");
  reg_expect(REG_CPL_DUPLICATE, status_count[ST_DUPLICATE], "CPL_DUPLICATE");
  reg_expect(REG_CPL_INVALID, status_count[ST_INVALID], "CPL_INVALID");
  stream_stop = 1'b1;
  drain();
  check_acl_counts();
  fulls_before_fill = brl_tb.u_sb.full_count;

  // A node bank filled to table full
  brl_tb.u_sb.full_packing_check = 1'b1;
  fill_start(12'(NUM_VRF / 2 + 1));
  fill_dense();
  check_equal("table full answers of the fill", fill_refused.size(),
              brl_tb.u_sb.full_count - fulls_before_fill);
  reg_expect(REG_CPL_FULL, status_count[ST_FULL], "CPL_FULL after the fill");
  reg_expect(REG_LAST_ERROR, {4'b0, last_error}, "LAST_ERROR after the fill");
  check_bank_words($sformatf("level %0d full", fill_level));

  // Deletes never answer table full, and the bank comes back whole. Emptying the large build's
  // bank takes about 8,000 deletes at some 150 clocks each, past the watchdog, so there only
  // the routes of the last four parents go, which shrink their arrays while the bank is full.
  if (fill_held.size() <= 1024) begin
    fill_clear();
    wait_engines_idle();
    check_bank_words($sformatf("level %0d emptied", fill_level));
    reg_expect(REG_LARGEST_CLASS + 12'(4 * fill_level), PAGE_GRANULES,
               "LARGEST_CLASS of the fill level after the deletes");
  end else begin
    fill_clear(64);
    check_bank_words($sformatf("level %0d after 64 deletes", fill_level));
  end
  check_equal("deletes answered table full", status_count[ST_FULL], brl_tb.u_sb.full_count);
  port_watch = 1'b0;
endtask

// Register master signals back to idle, as after a reset
static function automatic void axil_master_idle();
  brl_tb.u_axil.axil_awvalid = 1'b0;
  brl_tb.u_axil.axil_wvalid  = 1'b0;
  brl_tb.u_axil.axil_arvalid = 1'b0;
  brl_tb.u_axil.axil_bready  = 1'b0;
  brl_tb.u_axil.axil_rready  = 1'b0;
endfunction

// Presents a write's address, data or both and waits up to 20 clocks. A channel not yet taken
// stays valid, as a master must keep it until a reset.
static task automatic write_channels(input bit [11:0] addr, input bit [31:0] data,
                                     input bit with_address, input bit with_data,
                                     output bit address_taken, output bit data_taken);
  address_taken = 1'b0;
  data_taken = 1'b0;
  #(PORT_SKEW);
  brl_tb.u_axil.axil_bready = 1'b0;
  if (with_address) begin
    brl_tb.u_axil.axil_awvalid = 1'b1;
    brl_tb.u_axil.axil_awaddr  = addr;
  end
  if (with_data) begin
    brl_tb.u_axil.axil_wvalid = 1'b1;
    brl_tb.u_axil.axil_wdata  = data;
    brl_tb.u_axil.axil_wstrb  = 4'hF;
  end
  repeat (20) begin
    bit address_now;
    bit data_now;
    @(posedge brl_tb.clk);
    address_now = brl_tb.axil_awvalid && brl_tb.axil_awready;
    data_now = brl_tb.axil_wvalid && brl_tb.axil_wready;
    #(PORT_SKEW);
    if (address_now) begin
      address_taken = 1'b1;
      brl_tb.u_axil.axil_awvalid = 1'b0;
    end
    if (data_now) begin
      data_taken = 1'b1;
      brl_tb.u_axil.axil_wvalid = 1'b0;
    end
  end
endtask

static task automatic reset_now(input int clocks);
  brl_tb.reset_assert();
  axil_master_idle();
  repeat (clocks) @(posedge brl_tb.clk);
  brl_tb.reset_release();
endtask

// Commands queued with completions held, until the command port stops taking beats
static task automatic backlog_until_stalled(input int commands, output int accepted);
  int first;
  first = brl_tb.u_sb.accepted_seq;
  brl_tb.u_cmd.cpl_ready_percent = 0;
  for (int i = 0; i < commands; i++) begin
    acl_key_t key;
    key = random_v4_key();
    post_command(route_request(OP_ROUTE_ADD, key.vrf, key.dst, realistic_len(V4), 20'(i), V4));
  end
  @(posedge brl_tb.clk);
  #(PORT_SKEW);
  while (port_clock - port_last_cmd_beat < 1000 || port_first_cmd_ready < 0) begin
    if (command_requests.size() == 0) break;
    @(posedge brl_tb.clk);
    #(PORT_SKEW);
  end
  accepted = brl_tb.u_sb.accepted_seq - first;
  if (command_requests.size() == 0)
    fail($sformatf("all %0d commands were taken with no completion out", commands));
endtask

// Reset with results, completions and register responses held, then every port starts clean
static task automatic test_reset_ports();
  int capacity_before;
  int capacity_after;
  int commands_before;
  int commands_after;
  int waited;
  bit address_taken;
  bit data_taken;
  bit [127:0] beats[$];
  int seq;

  start();
  port_watch_start();
  port_keep_counts = 1'b0;
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_lookup.load_percent = 100;

  // Result FIFO full, command port stalled, a write response and read data held
  hold_until_stalled("before reset", capacity_before);
  backlog_until_stalled(40, commands_before);
  write_channels(REG_CONTROL, 32'h7, 1'b1, 1'b1, address_taken, data_taken);
  if (!address_taken || !data_taken) fail("CONTROL write not taken before the reset");
  #(PORT_SKEW);
  brl_tb.u_axil.axil_arvalid = 1'b1;
  brl_tb.u_axil.axil_araddr  = REG_ID;
  waited = 0;
  while (!(brl_tb.axil_bvalid && brl_tb.axil_rvalid) && waited < 50) begin
    @(posedge brl_tb.clk);
    #(PORT_SKEW);
    if (brl_tb.axil_arready) brl_tb.u_axil.axil_arvalid = 1'b0;
    waited++;
  end
  if (!brl_tb.axil_bvalid || !brl_tb.axil_rvalid)
    fail("register responses were not both waiting before the reset");
  if (!brl_tb.res_valid || !brl_tb.cpl_tvalid)
    fail("result or completion not waiting before the reset");
  $display("reset_ports: %0d results and %0d commands held when the reset came", capacity_before,
           commands_before);

  // Nothing from before the reset comes back
  reset_now(6);
  seq = brl_tb.u_sb.accepted_seq;
  for (int i = 0; i < 300; i++) begin
    @(posedge brl_tb.clk);
    if (brl_tb.axil_bvalid || brl_tb.axil_rvalid)
      fail($sformatf("register response %0d clocks after the reset with no request", i));
    if (brl_tb.res_valid || brl_tb.cpl_tvalid)
      fail($sformatf("result or completion %0d clocks after the reset", i));
  end
  wait_init();

  // Credits and command space come back whole
  hold_until_stalled("after reset", capacity_after);
  check_equal("results held after the reset", capacity_after, capacity_before);
  backlog_until_stalled(0, commands_after);
  commands_after = brl_tb.u_sb.accepted_seq - seq;
  check_equal("commands taken after the reset", commands_after, commands_before);
  brl_tb.u_lookup.res_ready_percent = 100;
  brl_tb.u_cmd.cpl_ready_percent = 100;
  wait_commands();
  drain();
  check_route_counts();

  // A write address taken alone must not pair with the data of a later write
  write_channels(REG_CONTROL, 32'h0, 1'b1, 1'b0, address_taken, data_taken);
  if (!address_taken) fail("write address alone was not taken");
  reset_now(4);
  wait_init();
  reg_write(REG_ID, 32'h5);
  reg_expect(REG_CONTROL, 0, "CONTROL after a reset cut a write at its address");

  // Likewise write data presented alone
  write_channels(REG_CONTROL, 32'hC, 1'b0, 1'b1, address_taken, data_taken);
  reset_now(4);
  wait_init();
  reg_write(REG_CONTROL, 32'h3);
  reg_expect(REG_CONTROL, 3, "CONTROL after a reset cut a write at its data");
  reg_write(REG_ID, 32'h0);
  reg_expect(REG_CONTROL, 3, "CONTROL after a refused write");

  // A reset in the middle of a long packet, then a good command
  good_beats(beats, OP_ROUTE_DEL, 16'hD000);
  repeat (300) beats.push_back({4{$urandom()}});
  post_raw(beats);
  repeat (100) @(posedge brl_tb.clk);
  if (brl_tb.u_sb.packet_beats.size() == 0) fail("the long packet was not under way at the reset");
  reset_now(3);
  wait_init();
  wait_commands();
  route_add(.vrf(4), .pfx(v4(10, 4, 0, 0)), .len(16), .nh(20'h00416));
  seq = last_seq();
  expect_status(seq, ST_OK, "route add after a reset cut a long packet");
  expect_route(4, V4, v4(10, 4, 7, 7), 1, 20'h00416, 16);
  port_watch = 1'b0;
endtask

// Ready outputs against STATUS bit 0 while the tables are cleared after a reset
static task automatic test_init_ready_edge();
  bit [31:0] data;
  bit [1:0] resp;
  longint address_clock;
  longint valid_clock;
  longint last_zero;
  longint first_one;
  int seq;

  start();
  port_watch_start();
  port_keep_counts = 1'b0;
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_lookup.load_percent = 100;
  for (int round = 0; round < 3; round++) begin
    brl_tb.reset_pulse(3 + round);
    seq = brl_tb.u_sb.accepted_seq;
    void'(brl_tb.u_lookup.post(make_key(4, V4, 0, v4(10, 4, 1, 1), 0, 0, 0, 0), 16'hFFFF));
    post_command(route_request(OP_ROUTE_ADD, 4, v4(10, 4, 0, 0), 16, 20'(round), V4));
    last_zero = -1;
    first_one = -1;
    while (first_one < 0 && port_clock < 200_000) begin
      timed_read(REG_STATUS, 0, data, resp, address_clock, valid_clock);
      if (resp != 2'b00) fail($sformatf("STATUS read during initialization answered %0d", resp));
      if (data[0]) first_one = valid_clock;
      else last_zero = address_clock;
    end
    $display(
        "init_ready_edge: STATUS read 0 with its address in clock %0d and 1 in clock %0d, req_ready from %0d, cmd_tready from %0d",
        last_zero, first_one, port_first_req_ready, port_first_cmd_ready);
    if (first_one < 0) fail("STATUS bit 0 never read 1");
    if (port_first_req_ready < 0 || port_first_req_ready > first_one)
      fail("req_ready still low once STATUS bit 0 read 1");
    if (port_first_cmd_ready < 0 || port_first_cmd_ready > first_one)
      fail("cmd_tready still low once STATUS bit 0 read 1");
    if (port_first_req_ready >= 0 && port_first_req_ready <= last_zero)
      fail("req_ready high while STATUS bit 0 still read 0");
    if (port_first_cmd_ready >= 0 && port_first_cmd_ready <= last_zero)
      fail("cmd_tready high while STATUS bit 0 still read 0");
    wait_commands();
    expect_status(seq + 1, ST_OK, "route add waiting through initialization");
    drain();
  end
  port_watch = 1'b0;
endtask

// Command tags at 0 and 0xFFFF, through completions and LAST_ERROR
static task automatic test_cmd_tags();
  bit [127:0] beats[$];
  bit [15:0] tags[$];
  int seq;

  start();
  tags = {16'h0000, 16'hFFFF, 16'h0000, 16'h8000, 16'hFFFF};
  brl_tb.u_cmd.gap_max = 0;
  brl_tb.u_cmd.cpl_ready_percent = 50;
  foreach (tags[i]) begin
    build_route(beats, OP_ROUTE_ADD, tags[i], 31, V4, 24, v4(10, 31, 8'(i), 0), 20'(i));
    send_raw(beats);
    build_route(beats, OP_ROUTE_DEL, tags[i], 31, V4, 24, v4(10, 32, 8'(i), 0), 0);
    send_raw(beats);
    seq = last_seq();
    expect_status(seq, ST_NOT_FOUND, "delete of an absent route");
    reg_expect(REG_LAST_ERROR, {4'b0, ST_NOT_FOUND, OP_ROUTE_DEL, tags[i]}, "LAST_ERROR");
    beats = {128'h0};
    beats[0][7:0] = 8'hFF;
    beats[0][23:8] = tags[i];
    send_raw(beats);
    beats[0][7:0] = OP_ACL_COMMIT;
    send_raw(beats);
    wait_commands();
    reg_expect(REG_LAST_ERROR, {4'b0, ST_INVALID, 8'hFF, tags[i]}, "LAST_ERROR");
  end
  expect_route(31, V4, v4(10, 31, 1, 1), 1, 20'(1), 24);
  reg_expect(REG_CPL_OK, status_count[ST_OK], "CPL_OK");
  reg_expect(REG_CPL_INVALID, status_count[ST_INVALID], "CPL_INVALID");
endtask
