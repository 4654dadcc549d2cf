// Transaction-level reference model of Barite-LPM
// Model arithmetic runs in int and decode leaves reserved bits unread, which is intended
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package brl_ref_pkg;

  // Build sizes
`ifdef BRL_BUILD_LARGE
  localparam int NUM_VRF = 4096;
  localparam int NUM_TUPLES = 16;
  localparam int RATED_RULES_PER_TUPLE = 1024;
  localparam int RATED_HOST_ROUTES = 65536;
  localparam int RESULT_SLOTS = 524288;
  localparam int NODE_BANK_WORDS[16] = '{
      10240, 10240, 10240, 10240, 47104, 129024, 59392, 30720,
      8192, 10240, 32768, 131072, 10240, 8192, 8192, 8192
  };
  localparam bit LARGE_BUILD = 1'b1;
  localparam int LOOKUP_LATENCY = 40;
  localparam int HOST_BUCKETS = 16384;
  localparam int ACL_BUCKETS = 512;
`else
  localparam int NUM_VRF = 256;
  localparam int NUM_TUPLES = 8;
  localparam int RATED_RULES_PER_TUPLE = 256;
  localparam int RATED_HOST_ROUTES = 4096;
  localparam int RESULT_SLOTS = 32768;
  localparam int NODE_BANK_WORDS[16] = '{
      768, 768, 1024, 2048, 4096, 4096, 4096, 4096,
      2048, 1024, 1024, 4096, 1024, 1024, 1024, 512
  };
  localparam bit LARGE_BUILD = 1'b0;
  localparam int LOOKUP_LATENCY = 40;
  localparam int HOST_BUCKETS = 1024;
  localparam int ACL_BUCKETS = 128;
`endif

  // Route bank reads of the update side return this many clocks after their
  // grant, and host way reads one clock later
  localparam int UPD_READ_CLOCKS = 3;
  localparam int HOST_READ_CLOCKS = 4;

  // Entries per hash bucket, and the stash of each tuple
  localparam int HOST_BUCKET_ENTRIES = 4;
  localparam int ACL_BUCKET_ENTRIES = 2;
  localparam int ACL_STASH_ENTRIES = 4;

  // Allocation rules: pages of 32 granules that no array crosses, result arrays of 1 to 30
  // slots and child arrays of 1 to 16 node words, and a delete reserve of one block of each
  // size below the largest. Bank 16 is the result bank.
  localparam int PAGE_GRANULES = 32;
  localparam int NODE_LEVELS = 16;
  localparam int RESULT_BANK = 16;
  localparam int MAX_CHILD_ARRAY = 16;
  localparam int MAX_RESULT_ARRAY = 30;
  localparam int NODE_RESERVE = 120;
  localparam int RESULT_RESERVE = 435;

  // Opcodes and status
  localparam bit [7:0] OP_ROUTE_ADD = 8'h01;
  localparam bit [7:0] OP_ROUTE_DEL = 8'h02;
  localparam bit [7:0] OP_ACL_ADD = 8'h03;
  localparam bit [7:0] OP_ACL_DEL = 8'h04;
  localparam bit [7:0] OP_ACL_COMMIT = 8'h05;

  localparam bit [3:0] ST_OK = 4'd0;
  localparam bit [3:0] ST_FULL = 4'd1;
  localparam bit [3:0] ST_NOT_FOUND = 4'd2;
  localparam bit [3:0] ST_DUPLICATE = 4'd3;
  localparam bit [3:0] ST_INVALID = 4'd4;

  localparam bit V4 = 1'b0;
  localparam bit V6 = 1'b1;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_BUILD0 = 12'h008;
  localparam bit [11:0] REG_BUILD1 = 12'h00C;
  localparam bit [11:0] REG_STATUS = 12'h010;
  localparam bit [11:0] REG_CONTROL = 12'h014;
  localparam bit [11:0] REG_LOOKUPS = 12'h020;
  localparam bit [11:0] REG_WALKS = 12'h024;
  localparam bit [11:0] REG_BUBBLES = 12'h028;
  localparam bit [11:0] REG_MALFORMED = 12'h02C;
  localparam bit [11:0] REG_CPL_OK = 12'h030;
  localparam bit [11:0] REG_CPL_FULL = 12'h034;
  localparam bit [11:0] REG_CPL_NOTFOUND = 12'h038;
  localparam bit [11:0] REG_CPL_DUPLICATE = 12'h03C;
  localparam bit [11:0] REG_CPL_INVALID = 12'h040;
  localparam bit [11:0] REG_ROUTES_V4 = 12'h050;
  localparam bit [11:0] REG_ROUTES_V6 = 12'h054;
  localparam bit [11:0] REG_HOST_ROUTES = 12'h058;
  localparam bit [11:0] REG_ACL_V0 = 12'h05C;
  localparam bit [11:0] REG_ACL_V1 = 12'h060;
  localparam bit [11:0] REG_LAST_ERROR = 12'h064;
  localparam bit [11:0] REG_FREE_WORDS = 12'h100;
  localparam bit [11:0] REG_LARGEST_CLASS = 12'h180;

  localparam bit [31:0] ID_VALUE = 32'h4252_4C4D;
  localparam bit [15:0] VERSION_MAJOR = 16'd1;
  localparam bit [15:0] VERSION_MINOR = 16'd0;
  localparam bit [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};

  // Transactions
  typedef struct packed {
    bit [11:0]  vrf;
    bit         fam;
    bit [127:0] src;
    bit [127:0] dst;
    bit [15:0]  sport;
    bit [15:0]  dport;
    bit [7:0]   proto;
    bit [5:0]   dscp;
  } acl_key_t;

  typedef struct packed {
    bit       vrf_exact;
    bit [7:0] src_len;
    bit [7:0] dst_len;
    bit [4:0] sport_len;
    bit [4:0] dport_len;
    bit       proto_exact;
    bit       dscp_exact;
  } acl_mask_t;

  typedef struct packed {
    bit [3:0] tuple;
    acl_key_t masked_key;
  } acl_id_t;

  typedef struct {
    bit [3:0]  tuple;
    acl_key_t  masked_key;
    acl_mask_t mask;
    bit [15:0] prio;
    bit [15:0] rule;
    bit [3:0]  action;
  } acl_rule_t;

  // One rule of a committed version
  typedef struct {
    acl_key_t  masked_key;
    bit [15:0] prio;
    bit [3:0]  tuple;
    bit [15:0] rule;
    bit [3:0]  action;
  } acl_scan_entry_t;

  typedef struct packed {
    bit [11:0]  vrf;
    bit         fam;
    bit [7:0]   len;
    bit [127:0] pfx;
  } route_key_t;

  typedef struct packed {
    bit [11:0]  vrf;
    bit         fam;
    bit [4:0]   level;
    bit [127:0] path;
  } trie_node_t;

  typedef struct {
    int        seq;
    bit        present;
    bit [19:0] nh;
  } route_event_t;

  typedef struct {
    bit [7:0]   opcode;
    bit [15:0]  tag;
    bit         malformed;
    bit         invalid;
    bit [11:0]  vrf;
    bit         fam;
    bit [7:0]   len;
    bit [127:0] pfx;
    bit [19:0]  nh;
    bit [3:0]   tuple;
    bit [15:0]  prio;
    bit [15:0]  rule;
    bit [3:0]   action;
    acl_key_t   key;
    acl_mask_t  mask;
  } cmd_t;

  typedef struct packed {
    bit        route_hit;
    bit [19:0] nh;
    bit [7:0]  len;
  } route_answer_t;

  typedef struct packed {
    bit        acl_hit;
    bit [15:0] rule;
    bit [3:0]  action;
  } acl_answer_t;

  // Field helpers
  function automatic bit [127:0] norm_addr(bit fam, bit [127:0] addr);
    return fam ? addr : {addr[31:0], 96'b0};
  endfunction

  function automatic bit [127:0] addr_mask(int len);
    if (len <= 0) return '0;
    if (len >= 128) return '1;
    return ~(128'h0) << (128 - len);
  endfunction

  function automatic bit [15:0] port_mask(int len);
    if (len <= 0) return '0;
    if (len >= 16) return '1;
    return ~(16'h0) << (16 - len);
  endfunction

  function automatic int max_len(bit fam);
    return fam ? 128 : 32;
  endfunction

  function automatic acl_key_t acl_masked(acl_key_t key, acl_mask_t mask);
    acl_key_t masked;
    masked.vrf   = mask.vrf_exact ? key.vrf : '0;
    masked.fam   = key.fam;
    masked.src   = norm_addr(key.fam, key.src) & addr_mask(mask.src_len);
    masked.dst   = norm_addr(key.fam, key.dst) & addr_mask(mask.dst_len);
    masked.sport = key.sport & port_mask(mask.sport_len);
    masked.dport = key.dport & port_mask(mask.dport_len);
    masked.proto = mask.proto_exact ? key.proto : '0;
    masked.dscp  = mask.dscp_exact ? key.dscp : '0;
    return masked;
  endfunction

  function automatic acl_key_t acl_care(bit fam, acl_mask_t mask);
    acl_key_t care;
    care.vrf   = mask.vrf_exact ? '1 : '0;
    care.fam   = 1'b1;
    care.src   = addr_mask(mask.src_len);
    care.dst   = addr_mask(mask.dst_len);
    care.sport = port_mask(mask.sport_len);
    care.dport = port_mask(mask.dport_len);
    care.proto = mask.proto_exact ? '1 : '0;
    care.dscp  = mask.dscp_exact ? '1 : '0;
    return care;
  endfunction

  function automatic route_key_t route_key(bit [11:0] vrf, bit fam, int len, bit [127:0] addr);
    route_key_t key;
    key.vrf = vrf;
    key.fam = fam;
    key.len = 8'(len);
    key.pfx = norm_addr(fam, addr) & addr_mask(len);
    return key;
  endfunction

  // Beat builders
  function automatic void build_route(
      ref bit [127:0] beats[$], input bit [7:0] opcode, input bit [15:0] tag, input bit [11:0] vrf,
      input bit fam, input bit [7:0] len, input bit [127:0] pfx, input bit [19:0] nh);
    bit [127:0] beat0;
    beat0 = '0;
    beat0[7:0] = opcode;
    beat0[23:8] = tag;
    beat0[39:28] = vrf;
    beat0[40] = fam;
    beat0[55:48] = len;
    beat0[83:64] = nh;
    beats = {beat0, pfx};
  endfunction

  function automatic void build_acl(
      ref bit [127:0] beats[$], input bit [7:0] opcode, input bit [15:0] tag, input bit [3:0] tuple,
      input acl_key_t key, input acl_mask_t mask, input bit [15:0] prio, input bit [15:0] rule,
      input bit [3:0] action);
    bit [127:0] beat0;
    bit [127:0] beat3;
    beat0 = '0;
    beat0[7:0] = opcode;
    beat0[23:8] = tag;
    beat0[27:24] = tuple;
    beat0[39:28] = key.vrf;
    beat0[40] = key.fam;
    beat0[63:48] = prio;
    beat0[79:64] = rule;
    beat0[83:80] = action;
    beat0[95:88] = key.proto;
    beat0[101:96] = key.dscp;
    beat3 = '0;
    beat3[15:0] = key.sport;
    beat3[31:16] = key.dport;
    beat3[39:32] = mask.src_len;
    beat3[47:40] = mask.dst_len;
    beat3[52:48] = mask.sport_len;
    beat3[60:56] = mask.dport_len;
    beat3[64] = mask.vrf_exact;
    beat3[65] = mask.proto_exact;
    beat3[66] = mask.dscp_exact;
    beats = {beat0, key.src, key.dst, beat3};
  endfunction

  function automatic int beats_needed(bit [7:0] opcode);
    case (opcode)
      OP_ROUTE_ADD, OP_ROUTE_DEL: return 2;
      OP_ACL_ADD, OP_ACL_DEL: return 4;
      OP_ACL_COMMIT: return 1;
      default: return 0;
    endcase
  endfunction

  // Packet decode and argument checks
  function automatic cmd_t decode(bit [127:0] beats[$]);
    cmd_t cmd;
    bit [127:0] beat0;
    bit [127:0] beat3;
    int needed;

    cmd = '{default: '0};
    beat0 = beats[0];
    cmd.opcode = beat0[7:0];
    cmd.tag = beat0[23:8];
    needed = beats_needed(cmd.opcode);
    if (needed == 0 || beats.size() != needed) begin
      cmd.malformed = 1'b1;
      cmd.invalid   = 1'b1;
      return cmd;
    end

    cmd.vrf = beat0[39:28];
    cmd.fam = beat0[40];
    case (cmd.opcode)
      OP_ROUTE_ADD, OP_ROUTE_DEL: begin
        cmd.len = beat0[55:48];
        cmd.nh  = (cmd.opcode == OP_ROUTE_ADD) ? beat0[83:64] : '0;
        cmd.pfx = beats[1];
        if (cmd.vrf >= NUM_VRF) cmd.invalid = 1'b1;
        if (!cmd.fam && cmd.len > 32) cmd.invalid = 1'b1;
        if (cmd.fam && cmd.len > 64 && cmd.len != 128) cmd.invalid = 1'b1;
      end
      OP_ACL_ADD, OP_ACL_DEL: begin
        beat3 = beats[3];
        cmd.tuple = beat0[27:24];
        cmd.key.vrf = beat0[39:28];
        cmd.key.fam = beat0[40];
        cmd.key.proto = beat0[95:88];
        cmd.key.dscp = beat0[101:96];
        cmd.key.src = beats[1];
        cmd.key.dst = beats[2];
        cmd.key.sport = beat3[15:0];
        cmd.key.dport = beat3[31:16];
        cmd.mask.src_len = beat3[39:32];
        cmd.mask.dst_len = beat3[47:40];
        cmd.mask.sport_len = beat3[52:48];
        cmd.mask.dport_len = beat3[60:56];
        cmd.mask.vrf_exact = beat3[64];
        cmd.mask.proto_exact = beat3[65];
        cmd.mask.dscp_exact = beat3[66];
        if (cmd.opcode == OP_ACL_ADD) begin
          cmd.prio   = beat0[63:48];
          cmd.rule   = beat0[79:64];
          cmd.action = beat0[83:80];
        end
        if (cmd.vrf >= NUM_VRF) cmd.invalid = 1'b1;
        if (cmd.tuple >= NUM_TUPLES) cmd.invalid = 1'b1;
        if (cmd.mask.src_len > max_len(cmd.fam)) cmd.invalid = 1'b1;
        if (cmd.mask.dst_len > max_len(cmd.fam)) cmd.invalid = 1'b1;
        if (cmd.mask.sport_len > 16 || cmd.mask.dport_len > 16) cmd.invalid = 1'b1;
      end
      default: ;
    endcase
    return cmd;
  endfunction

  // Model state
  route_event_t route_history[route_key_t][$];
  route_event_t route_last[route_key_t];
  bit [128:0] route_lengths[bit [12:0]];
  int route_count_v4;
  int route_count_v6;
  int host_count;

  // Committed rule sets sit in a ring of slots. Each slot keeps the rules in scan order,
  // a 64-bit fold of every masked key and the care bits of every tuple, so that a scan
  // compares the fold first and the whole key only where the folds agree.
  localparam int ACL_SET_RING = 64;

  acl_rule_t acl_staged[acl_id_t];
  int acl_set_id[ACL_SET_RING];
  acl_scan_entry_t acl_set_rules[ACL_SET_RING][$];
  bit [63:0] acl_set_fold[ACL_SET_RING][$];
  bit [3:0] acl_set_tuple[ACL_SET_RING][$];
  acl_key_t acl_set_care[ACL_SET_RING][16];
  bit [15:0] acl_set_tuples[ACL_SET_RING];
  int acl_oldest_set;
  longint acl_scans;
  longint acl_rules_compared;
  int acl_set_after[int];
  int acl_active_set;
  int acl_next_set;
  bit acl_active_version;
  int tuple_staged_count[16];
  int tuple_active_count[16];
  acl_mask_t tuple_mask[16];

  // Trie shape of the committed table: prefixes and child nodes per node, and the
  // granules in use per bank
  int node_prefixes[trie_node_t];
  int node_children[trie_node_t];
  int bank_used[RESULT_BANK+1];
  int bank_granules[RESULT_BANK+1];

  int status_count[5];
  int malformed_count;
  bit [27:0] last_error;

  // Reset clears both tables, counters and the version; seq numbering carries on
  function automatic void model_reset(int seq_now);
    route_history.delete();
    route_last.delete();
    route_lengths.delete();
    node_prefixes.delete();
    node_children.delete();
    foreach (bank_used[b]) begin
      bank_used[b] = 0;
      bank_granules[b] = (b == RESULT_BANK) ? RESULT_SLOTS : NODE_BANK_WORDS[b];
    end
    route_count_v4 = 0;
    route_count_v6 = 0;
    host_count = 0;
    acl_staged.delete();
    foreach (acl_set_id[slot]) acl_set_free(slot);
    acl_set_after.delete();
    acl_next_set   = 1;
    acl_active_set = 0;
    acl_oldest_set = 0;
    acl_set_id[0]  = 0;
    acl_set_after[seq_now] = 0;
    acl_active_version = 1'b0;
    last_error = '0;
    foreach (tuple_staged_count[t]) begin
      tuple_staged_count[t] = 0;
      tuple_active_count[t] = 0;
      tuple_mask[t] = '0;
    end
    model_clear_counters();
  endfunction

  function automatic void model_clear_counters();
    foreach (status_count[s]) status_count[s] = 0;
    malformed_count = 0;
  endfunction

  // Route table. The latest event of a key answers most questions with one search, and a
  // key that never held a route reads as the default event, which is absent.
  function automatic bit route_present_at(route_key_t key, int seq, output bit [19:0] nh);
    route_event_t last;
    last = route_last[key];
    nh = last.nh;
    if (last.seq <= seq) return last.present;
    nh = '0;
    for (int i = route_history[key].size() - 1; i >= 0; i--) begin
      if (route_history[key][i].seq <= seq) begin
        nh = route_history[key][i].nh;
        return route_history[key][i].present;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit route_present(route_key_t key);
    bit [19:0] nh;
    return route_present_at(key, 32'h7fff_ffff, nh);
  endfunction

  // Longest match by trying every length, longest first. Lengths that never held a
  // prefix in this VRF and family are skipped.
  function automatic route_answer_t route_answer(bit [11:0] vrf, bit fam, bit [127:0] dst, int seq);
    route_answer_t answer;
    bit [19:0] nh;
    bit [128:0] lengths;
    answer = '0;
    if (!route_lengths.exists({vrf, fam})) return answer;
    lengths = route_lengths[{vrf, fam}];
    if (fam && lengths[128] && route_present_at(route_key(vrf, fam, 128, dst), seq, nh)) begin
      answer.route_hit = 1'b1;
      answer.nh = nh;
      answer.len = 8'd128;
      return answer;
    end
    for (int len = fam ? 64 : 32; len >= 0; len--) begin
      if (lengths[len] && route_present_at(route_key(vrf, fam, len, dst), seq, nh)) begin
        answer.route_hit = 1'b1;
        answer.nh = nh;
        answer.len = 8'(len);
        return answer;
      end
    end
    return answer;
  endfunction

  // Trie shape
  function automatic trie_node_t trie_node(bit [11:0] vrf, bit fam, int level, bit [127:0] pfx);
    trie_node_t node;
    node.vrf = vrf;
    node.fam = fam;
    node.level = 5'(level);
    node.path = pfx & addr_mask(4 * level);
    return node;
  endfunction

  function automatic bit trie_has(trie_node_t node);
    return node_prefixes.exists(node);
  endfunction

  // Level of the node that holds a prefix, or -1 for /0 and host routes
  function automatic int trie_level(bit fam, int len);
    if (len == 0 || (fam && len == 128)) return -1;
    return (len - 1) / 4;
  endfunction

  function automatic void trie_add(route_key_t key);
    int target;
    target = trie_level(key.fam, key.len);
    if (target < 0) return;
    for (int level = 0; level <= target; level++) begin
      trie_node_t node;
      node = trie_node(key.vrf, key.fam, level, key.pfx);
      if (!trie_has(node)) begin
        node_prefixes[node] = 0;
        node_children[node] = 0;
        bank_used[level]++;
        if (level > 0) node_children[trie_node(key.vrf, key.fam, level - 1, key.pfx)]++;
      end
    end
    node_prefixes[trie_node(key.vrf, key.fam, target, key.pfx)]++;
    bank_used[RESULT_BANK]++;
  endfunction

  // A delete removes every node left with no prefix and no child, up the path
  function automatic void trie_delete(route_key_t key);
    int target;
    target = trie_level(key.fam, key.len);
    if (target < 0) return;
    node_prefixes[trie_node(key.vrf, key.fam, target, key.pfx)]--;
    bank_used[RESULT_BANK]--;
    for (int level = target; level >= 0; level--) begin
      trie_node_t node;
      node = trie_node(key.vrf, key.fam, level, key.pfx);
      if (node_prefixes[node] != 0 || node_children[node] != 0) break;
      node_prefixes.delete(node);
      node_children.delete(node);
      bank_used[level]--;
      if (level > 0) node_children[trie_node(key.vrf, key.fam, level - 1, key.pfx)]--;
    end
  endfunction

  // Node words per level of a prefix set, counted apart from the committed table
  bit profile_nodes[trie_node_t];
  int profile_need[NODE_LEVELS];

  function automatic void profile_clear();
    profile_nodes.delete();
    foreach (profile_need[level]) profile_need[level] = 0;
  endfunction

  function automatic void profile_add(bit [11:0] vrf, bit fam, int len, bit [127:0] pfx);
    route_key_t key;
    key = route_key(vrf, fam, len, pfx);
    for (int level = 0; level <= trie_level(fam, len); level++) begin
      trie_node_t node;
      node = trie_node(vrf, fam, level, key.pfx);
      if (!profile_nodes.exists(node)) begin
        profile_nodes[node] = 1'b1;
        profile_need[level]++;
      end
    end
  endfunction

  // Whether the arrays of one bank, its delete reserve and one more array of the given size
  // can be placed in its pages if the bank were packed afresh. Best fit by decreasing size,
  // so a no may be pessimistic. The hardware never repacks, so a yes alone does not mean
  // the add has a free run.
  function automatic bit bank_fits(int bank, int extra);
    int sizes[PAGE_GRANULES+1];
    int room[PAGE_GRANULES+1];
    int largest;
    largest = (bank == RESULT_BANK) ? MAX_RESULT_ARRAY : MAX_CHILD_ARRAY;
    foreach (sizes[n]) begin
      sizes[n] = 0;
      room[n] = 0;
    end
    room[PAGE_GRANULES] = bank_granules[bank] / PAGE_GRANULES;
    for (int n = 1; n < largest; n++) sizes[n]++;
    sizes[extra]++;
    if (bank == 0) begin
      sizes[1] += bank_used[0];
    end else if (bank == RESULT_BANK) begin
      foreach (node_prefixes[node]) if (node_prefixes[node] != 0) sizes[node_prefixes[node]]++;
    end else begin
      foreach (node_children[node])
      if (node.level == bank - 1 && node_children[node] != 0) sizes[node_children[node]]++;
    end
    for (int n = PAGE_GRANULES; n >= 1; n--) begin
      repeat (sizes[n]) begin
        int free_run;
        free_run = n;
        while (free_run <= PAGE_GRANULES && room[free_run] == 0) free_run++;
        if (free_run > PAGE_GRANULES) return 1'b0;
        room[free_run]--;
        room[free_run-n]++;
      end
    end
    return 1'b1;
  endfunction

  // Whether every free granule of one bank could lie in runs shorter than the given size.
  // The allocator never moves a live array, so a bank can hold plenty of free granules and
  // still no run that an add needs. A page with no free run of n granules has a used granule
  // in every n, so at most 32 - 32/n of its granules are free. For one granule this leaves
  // only the count, and the delete reserve is taken as fully held.
  function automatic bit bank_may_fragment(int bank, int size);
    int largest;
    int free_granules;
    largest = (bank == RESULT_BANK) ? MAX_RESULT_ARRAY : MAX_CHILD_ARRAY;
    free_granules = bank_granules[bank] - bank_used[bank] - largest * (largest - 1) / 2;
    return free_granules <=
        bank_granules[bank] / PAGE_GRANULES * (PAGE_GRANULES - PAGE_GRANULES / size);
  endfunction

  // Whether an add of one array of the given size may be refused in one bank
  function automatic bit bank_may_refuse(int bank, int size);
    return !bank_fits(bank, size) || bank_may_fragment(bank, size);
  endfunction

  // Whether table full is allowed for a route add: some bank that the add needs a new array
  // in may have no free run of that size
  function automatic bit route_full_allowed(cmd_t cmd, output string reason);
    route_key_t key;
    int target;
    int level;
    int size;
    key = route_key(cmd.vrf, cmd.fam, cmd.len, cmd.pfx);
    target = trie_level(key.fam, key.len);
    reason = "";
    if (target < 0) begin
      reason = "no bank array needed";
      return 1'b1;
    end

    // Result array
    size = 1;
    if (trie_has(trie_node(key.vrf, key.fam, target, key.pfx)))
      size = node_prefixes[trie_node(key.vrf, key.fam, target, key.pfx)] + 1;
    reason = $sformatf("result bank array of %0d with %0d of %0d slots in use", size,
                       bank_used[RESULT_BANK], bank_granules[RESULT_BANK]);
    if (bank_may_refuse(RESULT_BANK, size)) return 1'b1;

    // Grown child array, then single words down to the target
    level = 0;
    while (level <= target && trie_has(trie_node(key.vrf, key.fam, level, key.pfx))) level++;
    for (int bank = level; bank <= target; bank++) begin
      size = 1;
      if (bank == level && bank > 0)
        size = node_children[trie_node(key.vrf, key.fam, bank - 1, key.pfx)] + 1;
      reason = {reason, $sformatf(", node bank %0d array of %0d with %0d of %0d in use", bank,
                                  size, bank_used[bank], bank_granules[bank])};
      if (bank_may_refuse(bank, size)) return 1'b1;
    end
    reason = {"every bank has a free run for its array: ", reason};
    return 1'b0;
  endfunction

  // ACL
  function automatic bit tuple_holds_rules(bit [3:0] tuple);
    return tuple_staged_count[tuple] != 0 || tuple_active_count[tuple] != 0;
  endfunction

  function automatic bit [63:0] acl_fold(acl_key_t key);
    bit [319:0] wide;
    wide = 320'(key);
    return wide[63:0] ^ wide[127:64] ^ wide[191:128] ^ wide[255:192] ^ wide[319:256];
  endfunction

  function automatic void acl_set_free(int slot);
    acl_set_id[slot] = -1;
    acl_set_rules[slot].delete();
    acl_set_fold[slot].delete();
    acl_set_tuple[slot].delete();
    acl_set_tuples[slot] = '0;
    foreach (acl_set_care[slot][tuple]) acl_set_care[slot][tuple] = '0;
  endfunction

  function automatic int acl_set_slot(int set);
    int slot;
    slot = set % ACL_SET_RING;
    if (acl_set_id[slot] != set) $fatal(1, "model: ACL rule set %0d is no longer kept", set);
    return slot;
  endfunction

  // Brute-force scan over every rule of a version. The list is sorted by priority,
  // highest first, and then by tuple, lowest first, so the first match wins. The rules of
  // one tuple share its mask, so the lookup is masked once per tuple.
  function automatic acl_answer_t acl_answer(int set, acl_key_t key, bit [3:0] default_action);
    acl_answer_t answer;
    acl_key_t lookup;
    acl_key_t masked[16];
    bit [63:0] folds[16];
    int slot;
    int count;
    answer = '0;
    answer.action = default_action;
    lookup = key;
    lookup.src = norm_addr(key.fam, key.src);
    lookup.dst = norm_addr(key.fam, key.dst);
    acl_scans++;
    slot = acl_set_slot(set);
    count = acl_set_fold[slot].size();
    if (count == 0) return answer;
    for (int tuple = 0; tuple < 16; tuple++) begin
      if (!acl_set_tuples[slot][tuple]) continue;
      masked[tuple] = lookup & acl_set_care[slot][tuple];
      folds[tuple]  = acl_fold(masked[tuple]);
    end
    for (int i = 0; i < count; i++) begin
      bit [3:0] tuple;
      tuple = acl_set_tuple[slot][i];
      if (acl_set_fold[slot][i] != folds[tuple]) continue;
      if (acl_set_rules[slot][i].masked_key != masked[tuple]) continue;
      answer.acl_hit = 1'b1;
      answer.rule = acl_set_rules[slot][i].rule;
      answer.action = acl_set_rules[slot][i].action;
      acl_rules_compared += i + 1;
      return answer;
    end
    acl_rules_compared += count;
    return answer;
  endfunction

  // Drops rule sets that no pending lookup can still use
  function automatic void acl_prune(int oldest_set);
    acl_oldest_set = oldest_set;
    foreach (acl_set_id[slot])
    if (acl_set_id[slot] >= 0 && acl_set_id[slot] < oldest_set &&
        acl_set_id[slot] != acl_active_set)
      acl_set_free(slot);
  endfunction

  // Builds a new committed set from the staged rules
  function automatic void acl_set_build(int set);
    acl_scan_entry_t entries[$];
    acl_mask_t masks[16];
    int slot;
    slot = set % ACL_SET_RING;
    if (acl_set_id[slot] >= acl_oldest_set || acl_set_id[slot] == acl_active_set)
      $fatal(1, "model: ACL rule set %0d still in use when set %0d needs its slot",
             acl_set_id[slot], set);
    acl_set_free(slot);
    acl_set_id[slot] = set;
    foreach (acl_staged[staged_id]) begin
      acl_scan_entry_t entry;
      bit [3:0] tuple;
      tuple = acl_staged[staged_id].tuple;
      if (acl_set_tuples[slot][tuple] && masks[tuple] != acl_staged[staged_id].mask)
        $fatal(1, "model: tuple %0d holds rules of two masks", tuple);
      acl_set_tuples[slot][tuple] = 1'b1;
      masks[tuple] = acl_staged[staged_id].mask;
      entry.masked_key = acl_staged[staged_id].masked_key;
      entry.prio = acl_staged[staged_id].prio;
      entry.tuple = tuple;
      entry.rule = acl_staged[staged_id].rule;
      entry.action = acl_staged[staged_id].action;
      entries.push_back(entry);
    end
    entries.rsort() with ({item.prio, ~item.tuple});
    foreach (entries[i]) begin
      acl_set_rules[slot].push_back(entries[i]);
      acl_set_fold[slot].push_back(acl_fold(entries[i].masked_key));
      acl_set_tuple[slot].push_back(entries[i].tuple);
    end
    for (int tuple = 0; tuple < 16; tuple++)
    acl_set_care[slot][tuple] = acl_set_tuples[slot][tuple] ? acl_care(1'b0, masks[tuple]) : '0;
  endfunction

  // Command status against the current state
  function automatic bit [3:0] expected_status(cmd_t cmd);
    acl_id_t id;
    if (cmd.invalid) return ST_INVALID;
    case (cmd.opcode)
      OP_ROUTE_ADD:
      return route_present(route_key(cmd.vrf, cmd.fam, cmd.len, cmd.pfx)) ? ST_DUPLICATE : ST_OK;
      OP_ROUTE_DEL:
      return route_present(route_key(cmd.vrf, cmd.fam, cmd.len, cmd.pfx)) ? ST_OK : ST_NOT_FOUND;
      OP_ACL_ADD, OP_ACL_DEL: begin
        if (tuple_holds_rules(cmd.tuple) && tuple_mask[cmd.tuple] != cmd.mask) return ST_INVALID;
        id.tuple = cmd.tuple;
        id.masked_key = acl_masked(cmd.key, cmd.mask);
        if (cmd.opcode == OP_ACL_ADD) return acl_staged.exists(id) ? ST_DUPLICATE : ST_OK;
        return acl_staged.exists(id) ? ST_OK : ST_NOT_FOUND;
      end
      OP_ACL_COMMIT: return ST_OK;
      default: return ST_INVALID;
    endcase
  endfunction

  // Apply a completed command; only ok changes anything
  function automatic void model_apply(cmd_t cmd, int seq, bit [3:0] status);
    route_key_t key;
    route_event_t event_entry;
    acl_id_t id;
    acl_rule_t rule;

    status_count[status]++;
    if (cmd.malformed) malformed_count++;
    if (status != ST_OK) last_error = {status, cmd.opcode, cmd.tag};

    if (status == ST_OK) begin
      case (cmd.opcode)
        OP_ROUTE_ADD, OP_ROUTE_DEL: begin
          key = route_key(cmd.vrf, cmd.fam, cmd.len, cmd.pfx);
          event_entry.seq = seq;
          event_entry.present = (cmd.opcode == OP_ROUTE_ADD);
          event_entry.nh = cmd.nh;
          route_history[key].push_back(event_entry);
          route_last[key] = event_entry;
          if (!route_lengths.exists({cmd.vrf, cmd.fam})) route_lengths[{cmd.vrf, cmd.fam}] = '0;
          route_lengths[{cmd.vrf, cmd.fam}][key.len] = 1'b1;
          if (event_entry.present) trie_add(key);
          else trie_delete(key);
          if (cmd.fam && cmd.len == 128) host_count += event_entry.present ? 1 : -1;
          else if (cmd.fam) route_count_v6 += event_entry.present ? 1 : -1;
          else route_count_v4 += event_entry.present ? 1 : -1;
        end
        OP_ACL_ADD: begin
          if (!tuple_holds_rules(cmd.tuple)) tuple_mask[cmd.tuple] = cmd.mask;
          id.tuple = cmd.tuple;
          id.masked_key = acl_masked(cmd.key, cmd.mask);
          rule.tuple = cmd.tuple;
          rule.masked_key = id.masked_key;
          rule.mask = cmd.mask;
          rule.prio = cmd.prio;
          rule.rule = cmd.rule;
          rule.action = cmd.action;
          acl_staged[id] = rule;
          tuple_staged_count[cmd.tuple]++;
        end
        OP_ACL_DEL: begin
          id.tuple = cmd.tuple;
          id.masked_key = acl_masked(cmd.key, cmd.mask);
          acl_staged.delete(id);
          tuple_staged_count[cmd.tuple]--;
        end
        OP_ACL_COMMIT: begin
          acl_set_build(acl_next_set);
          acl_active_set = acl_next_set;
          acl_next_set++;
          acl_active_version = !acl_active_version;
          foreach (tuple_active_count[t]) tuple_active_count[t] = tuple_staged_count[t];
        end
        default: ;
      endcase
    end
    acl_set_after[seq] = acl_active_set;
  endfunction

  function automatic int acl_live_count(bit version);
    return (version == acl_active_version) ? acl_set_rules[acl_set_slot(acl_active_set)].size() :
        acl_staged.num();
  endfunction

endpackage
