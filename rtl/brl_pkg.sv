// Barite-LPM shared types, widths and build parameters
package brl_pkg;

  // Build sizes
  // verilog_format: off
`ifdef BRL_BUILD_LARGE
  localparam int NUM_VRF = 4096;
  localparam int NUM_TUPLES = 16;
  localparam int ACL_BUCKETS = 512;
  localparam int HOST_BUCKETS = 16384;
  localparam int RES_WORDS = 131072;
  // Every level holds a node for each VRF and family that reaches it, beside
  // the delete reserve. Busy levels get about twice the node words that the
  // full-size test tables need there, and L4 takes the remainder.
  localparam int LEVEL_DEPTH[16] = '{
      10240, 10240, 10240, 10240, 47104, 129024, 59392, 30720,
      8192, 10240, 32768, 131072, 10240, 8192, 8192, 8192
  };
  localparam bit BUILD_LARGE = 1'b1;
`elsif BRL_BUILD_FORMAL
  // Proof harness sizes
  localparam int NUM_VRF = 16;
  localparam int NUM_TUPLES = 4;
  localparam int ACL_BUCKETS = 2;
  localparam int HOST_BUCKETS = 4;
  localparam int RES_WORDS = 2;
  localparam int LEVEL_DEPTH[16] = '{default: 8};
  localparam bit BUILD_LARGE = 1'b0;
`else
  localparam int NUM_VRF = 256;
  localparam int NUM_TUPLES = 8;
  localparam int ACL_BUCKETS = 128;
  localparam int HOST_BUCKETS = 1024;
  localparam int RES_WORDS = 8192;
  // As in the large build, every level holds a node for each VRF and family
  // that reaches it, beside the delete reserve.
  localparam int LEVEL_DEPTH[16] = '{
      768, 768, 1024, 2048, 4096, 4096, 4096, 4096,
      2048, 1024, 1024, 4096, 1024, 1024, 1024, 512
  };
  localparam bit BUILD_LARGE = 1'b0;
`endif
  // verilog_format: on

  // Trie depth and page geometry
  // Proof harnesses take two levels and pages of four granules to keep the
  // allocator's initialization and quarantine within a useful proof depth.
`ifdef BRL_BUILD_FORMAL
  localparam int NUM_LEVELS = 2;
  localparam int MAX_CHILD_ARRAY = 3;
  localparam int MAX_RES_ARRAY = 3;
  localparam int PAGE_GRANULES = 4;
`else
  localparam int NUM_LEVELS = 16;
  localparam int MAX_CHILD_ARRAY = 16;
  localparam int MAX_RES_ARRAY = 30;
  localparam int PAGE_GRANULES = 32;
`endif

  // Field widths
  localparam int VRF_W = 12;
  localparam int ADDR_W = 128;
  localparam int NH_W = 20;
  localparam int LEN_W = 8;
  localparam int PORT_W = 16;
  localparam int PORT_LEN_W = 5;
  localparam int PROTO_W = 8;
  localparam int DSCP_W = 6;
  localparam int LEVEL_W = 4;
  localparam int STRIDE_W = 4;
  localparam int DEPTH_W = 3;
  localparam int TAG_W = 16;
  localparam int PRIO_W = 16;
  localparam int RULE_W = 16;
  localparam int ACTION_W = 4;
  localparam int TUPLE_W = 4;
  localparam int STATUS_W = 4;
  localparam int OPCODE_W = 8;
  localparam int IBM_W = 30;
  localparam int IBM_POS_W = $clog2(IBM_W);
  localparam int EBM_W = 16;
  localparam int HOST_WAYS = 2;
  localparam int HOST_ENTRIES = 4;
  localparam int ACL_ENTRIES = 2;
  localparam int STASH_ENTRIES = 4;
  localparam int RES_LANES = 4;
  localparam int MOVE_BOUND = 8;

  function automatic int deepest_level();
    int deepest;
    deepest = 0;
    foreach (LEVEL_DEPTH[level]) begin
      if (LEVEL_DEPTH[level] > deepest) deepest = LEVEL_DEPTH[level];
    end
    return deepest;
  endfunction

  // Derived widths
  // Node pointers are never narrower than 12 bits, which gives the proof
  // harnesses the small build's pointer.
  localparam int MAX_LEVEL_DEPTH = deepest_level() > 4096 ? deepest_level() : 4096;
  localparam int ROOT_ENTRIES = 2 * NUM_VRF;
  localparam int ROOT_AW = $clog2(ROOT_ENTRIES);
  localparam int NODE_PTR_W = $clog2(MAX_LEVEL_DEPTH);
  localparam int RES_AW = $clog2(RES_WORDS);
  localparam int RES_SLOT_W = RES_AW + 2;
  localparam int HOST_AW = $clog2(HOST_BUCKETS);
  localparam int ACL_AW = $clog2(ACL_BUCKETS);
  localparam int ALLOC_BANKS = NUM_LEVELS + 1;
  localparam int ALLOC_BANK_W = 5;
  localparam int ALLOC_SIZE_W = 5;
  localparam int ALLOC_PTR_W = RES_SLOT_W > NODE_PTR_W ? RES_SLOT_W : NODE_PTR_W;
  localparam int RES_BANK = NUM_LEVELS;
  localparam int COUNT_W = 24;
  localparam int CLASS_W = $clog2(PAGE_GRANULES + 1);

  // Pipeline stages
  // Stages count clocks after the intake register (cycle 0), and a few are
  // named for reference only. A bank named by STG_*_ACC or stg_level_acc() is
  // claimed in that cycle and loads its input registers, and the RAM sees the
  // access one clock later.
  // verilator lint_off UNUSEDPARAM
  localparam int STG_ROOT_ACC = 0;
  localparam int STG_HOST_ACC = 1;
  localparam int STG_ACL_ACC = 1;
  localparam int STG_LVL0_ACC = 2;
  // The best slot of the last level is registered for one clock before the
  // result bank is claimed, so that a lookup claims it only for a slot match.
  localparam int STG_RES_ACC = STG_LVL0_ACC + 2 * NUM_LEVELS + 2;
  localparam int STG_MERGE = STG_RES_ACC + 2;
  // brl_acl_probe presents its result one clock before the merge, which
  // registers it on arrival.
  localparam int STG_ACL_OUT = STG_MERGE - 1;
  localparam int PIPE_DEPTH = STG_MERGE + 1;
  localparam int LOOKUP_LATENCY = PIPE_DEPTH + 1;
  // A route bank read granted to brl_lpm_upd in cycle n has its data on the
  // pipe's read data output in cycle n + UPD_READ_CLOCKS, and a host way read
  // one clock later, because its tiles register their data beside the macros.
  localparam int UPD_READ_CLOCKS = 3;
  localparam int HOST_READ_CLOCKS = UPD_READ_CLOCKS + 1;
  localparam int RESULT_FIFO_DEPTH = PIPE_DEPTH + 4;
  localparam int QUARANTINE_CLOCKS = PIPE_DEPTH + 2;
  localparam int BUBBLE_PERIOD = 32;
  localparam int ACL_DRAIN_CLOCKS = 6;

  // verilator lint_on UNUSEDPARAM

  function automatic int stg_level_acc(input int level);
    return STG_LVL0_ACC + 2 * level;
  endfunction

  // Opcodes and status codes
  localparam logic [OPCODE_W-1:0] OP_ROUTE_ADD = 8'h01;
  localparam logic [OPCODE_W-1:0] OP_ROUTE_DEL = 8'h02;
  localparam logic [OPCODE_W-1:0] OP_ACL_ADD = 8'h03;
  localparam logic [OPCODE_W-1:0] OP_ACL_DEL = 8'h04;
  localparam logic [OPCODE_W-1:0] OP_ACL_COMMIT = 8'h05;

  typedef enum logic [STATUS_W-1:0] {
    STATUS_OK         = 4'd0,
    STATUS_TABLE_FULL = 4'd1,
    STATUS_NOT_FOUND  = 4'd2,
    STATUS_DUPLICATE  = 4'd3,
    STATUS_INVALID    = 4'd4
  } status_e;

  localparam logic FAM_V4 = 1'b0;
  localparam logic FAM_V6 = 1'b1;

  // Table formats
  typedef struct packed {
    logic                  def_valid;
    logic [NH_W-1:0]       def_nh;
    logic                  node_valid;
    logic [NODE_PTR_W-1:0] node_ptr;
  } root_entry_t;

  typedef struct packed {
    logic [IBM_W-1:0]      ibm;
    logic [EBM_W-1:0]      ebm;
    logic [NODE_PTR_W-1:0] child_ptr;
    logic [RES_SLOT_W-1:0] res_ptr;
  } node_word_t;

  typedef logic [RES_LANES-1:0][NH_W-1:0] res_word_t;

  typedef struct packed {
    logic              valid;
    logic [VRF_W-1:0]  vrf;
    logic [ADDR_W-1:0] addr;
    logic [NH_W-1:0]   nh;
  } host_entry_t;

  typedef host_entry_t [HOST_ENTRIES-1:0] host_bucket_t;

  typedef struct packed {
    logic [VRF_W-1:0]   vrf;
    logic               fam;
    logic [ADDR_W-1:0]  src;
    logic [ADDR_W-1:0]  dst;
    logic [PORT_W-1:0]  sport;
    logic [PORT_W-1:0]  dport;
    logic [PROTO_W-1:0] proto;
    logic [DSCP_W-1:0]  dscp;
  } acl_key_t;

  typedef struct packed {
    logic                  vrf_exact;
    logic [LEN_W-1:0]      src_len;
    logic [LEN_W-1:0]      dst_len;
    logic [PORT_LEN_W-1:0] sport_len;
    logic [PORT_LEN_W-1:0] dport_len;
    logic                  proto_exact;
    logic                  dscp_exact;
  } acl_mask_t;

  typedef struct packed {
    logic [1:0]          live;
    acl_key_t            key;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
  } acl_entry_t;

  typedef acl_entry_t [ACL_ENTRIES-1:0] acl_bucket_t;
  typedef acl_entry_t [STASH_ENTRIES-1:0] acl_stash_t;

  // Lookup path
  typedef struct packed {
    logic [VRF_W-1:0]   vrf;
    logic               fam;
    logic [ADDR_W-1:0]  dst;
    logic [ADDR_W-1:0]  src;
    logic [PORT_W-1:0]  sport;
    logic [PORT_W-1:0]  dport;
    logic [PROTO_W-1:0] proto;
    logic [DSCP_W-1:0]  dscp;
    logic [TAG_W-1:0]   tag;
  } lookup_req_t;

  typedef struct packed {
    logic [VRF_W-1:0]  vrf;
    logic              fam;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } walk_req_t;

  // Intake slot
  // Addresses are normalized, with IPv4 in bits [127:96].
  typedef struct packed {
    logic             lookup;
    logic             walk;
    lookup_req_t      req;
    logic             version;
    logic             vrf_err;
    logic [LEN_W-1:0] walk_len;
  } intake_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic                route_hit;
    logic [NH_W-1:0]     nh;
    logic [LEN_W-1:0]    len;
    logic                acl_hit;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
    logic                error;
  } result_t;

  typedef struct packed {
    logic                acl_hit;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
  } acl_result_t;

  // Walk reports
  typedef struct packed {
    logic [LEVEL_W-1:0]    level;
    logic [NODE_PTR_W-1:0] addr;
    node_word_t            word;
  } walk_node_t;

  typedef struct packed {logic [HOST_WAYS-1:0][HOST_AW-1:0] addr;} walk_host_t;

  // Update-side bank accesses
  typedef struct packed {
    logic               we;
    logic [ROOT_AW-1:0] addr;
    root_entry_t        wdata;
  } root_acc_t;

  typedef struct packed {
    logic                  we;
    logic [NODE_PTR_W-1:0] addr;
    node_word_t            wdata;
  } node_acc_t;

  typedef struct packed {
    logic [RES_LANES-1:0] lane_we;
    logic [RES_AW-1:0]    addr;
    res_word_t            wdata;
  } res_acc_t;

  typedef struct packed {
    logic               we;
    logic [HOST_AW-1:0] addr;
    host_bucket_t       wdata;
  } host_acc_t;

  typedef struct packed {
    logic              we;
    logic [ACL_AW-1:0] addr;
    acl_bucket_t       wdata;
  } acl_acc_t;

  // Engine commands
  typedef struct packed {
    logic              del;
    logic [VRF_W-1:0]  vrf;
    logic              fam;
    logic [LEN_W-1:0]  len;
    logic [ADDR_W-1:0] pfx;
    logic [NH_W-1:0]   nh;
  } route_cmd_t;

  typedef enum logic [1:0] {
    ACL_OP_ADD    = 2'd0,
    ACL_OP_DEL    = 2'd1,
    ACL_OP_COMMIT = 2'd2
  } acl_op_e;

  typedef struct packed {
    acl_op_e             op;
    logic [TUPLE_W-1:0]  tuple;
    acl_key_t            key;
    acl_mask_t           mask;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
  } acl_cmd_t;

  // Allocator requests
  typedef struct packed {
    logic [ALLOC_BANK_W-1:0] bank;
    logic [ALLOC_SIZE_W-1:0] size;
    logic                    for_delete;
  } alloc_req_t;

  typedef struct packed {
    logic                   ok;
    logic [ALLOC_PTR_W-1:0] ptr;
  } alloc_rsp_t;

  typedef struct packed {
    logic [ALLOC_BANK_W-1:0] bank;
    logic [ALLOC_PTR_W-1:0]  ptr;
    logic [ALLOC_SIZE_W-1:0] size;
    logic                    quarantine;
    logic                    refill;
  } alloc_free_t;

  // Occupancy for the registers
  typedef struct packed {
    logic [COUNT_W-1:0] routes_v4;
    logic [COUNT_W-1:0] routes_v6;
    logic [COUNT_W-1:0] host_routes;
  } lpm_stats_t;

  typedef struct packed {
    logic [COUNT_W-1:0] entries_v0;
    logic [COUNT_W-1:0] entries_v1;
  } acl_stats_t;

  typedef logic [ALLOC_BANKS-1:0][COUNT_W-1:0] alloc_free_words_t;

  // Longest free run of any page in each bank, or 0 when the bank has no free
  // granule.
  typedef logic [ALLOC_BANKS-1:0][CLASS_W-1:0] alloc_class_t;

  // Fixed hashes
  // An index is the key, read as a polynomial over GF(2), modulo a primitive
  // polynomial of the index width, XORed with a constant offset per way. Two
  // key bits then move the index the same way only if their positions differ
  // by a multiple of 2^width - 1, and no key bit is ignored. We precompute each
  // hash as a constant XOR matrix at elaboration, so every index bit is one XOR
  // tree and simulation stays fast.
  //
  // An ACL key is first folded to at most 32 bits and only the fold goes
  // through the matrix, which costs about a third of a full 315-bit matrix. The
  // two ways fold modulo different widths (32 and 29), so two keys that differ
  // in two bits never share both buckets.
  localparam int ACL_KEY_W = $bits(acl_key_t);
  localparam int ACL_FOLD_W = 32;
  localparam int ACL_FOLD_USED[2] = '{32, 29};
  localparam int HOST_KEY_W = VRF_W + ADDR_W;
  localparam logic [15:0] HASH_OFFSET[2] = '{16'h1D0F, 16'hFFFF};

  typedef logic [ACL_AW-1:0][ACL_FOLD_W-1:0] acl_hash_matrix_t;
  typedef logic [HOST_AW-1:0][HOST_KEY_W-1:0] host_hash_matrix_t;

  // Primitive polynomials without their top term, for the index widths of the
  // three builds. A width missing here gets zero, which leaves most key bits
  // out of the index, so the column check of make test fails on it.
  //
  // Way 1 of width 1 (the formal build's ACL) takes x, so its index is fold
  // position 0 alone. With x + 1 in both ways, both indexes would be the key's
  // parity, every key would get the same pair of buckets and no cuckoo path
  // could exist.
  function automatic logic [15:0] hash_poly(input int width, input logic way);
    case (width)
      1: return way ? 16'h0000 : 16'h0001;
      2: return 16'h0003;
      7: return way ? 16'h0039 : 16'h0065;
      9: return way ? 16'h016D : 16'h0173;
      10: return way ? 16'h031D : 16'h001B;
      14: return way ? 16'h00CF : 16'h3303;
      default: return 16'h0000;
    endcase
  endfunction

  function automatic logic [16:0] hash_times_x(input logic [16:0] value, input int width,
                                               input logic way);
    logic [16:0] product;
    product = value << 1;
    if (product[width]) product ^= (17'd1 << width) | 17'(hash_poly(width, way));
    return product;
  endfunction

  // Column i holds x^i modulo the polynomial
  function automatic acl_hash_matrix_t acl_hash_matrix(input logic way);
    acl_hash_matrix_t m;
    logic [16:0] column;
    m = '0;
    column = 17'd1;
    for (int i = 0; i < ACL_FOLD_USED[way]; i++) begin
      for (int j = 0; j < ACL_AW; j++) m[j][i] = column[j];
      column = hash_times_x(column, ACL_AW, way);
    end
    return m;
  endfunction

  function automatic host_hash_matrix_t host_hash_matrix(input logic way);
    host_hash_matrix_t m;
    logic [16:0] column;
    column = 17'd1;
    for (int i = 0; i < HOST_KEY_W; i++) begin
      for (int j = 0; j < HOST_AW; j++) m[j][i] = column[j];
      column = hash_times_x(column, HOST_AW, way);
    end
    return m;
  endfunction

  localparam acl_hash_matrix_t ACL_HASH_MATRIX[2] = '{acl_hash_matrix(1'b0), acl_hash_matrix(1'b1)};
  localparam host_hash_matrix_t HOST_HASH_MATRIX[2] = '{
      host_hash_matrix(1'b0),
      host_hash_matrix(1'b1)
  };

  // A call with a variable way builds both hashes and a mux.
  function automatic logic [ACL_AW-1:0] acl_hash(input acl_key_t key, input logic way);
    logic [ACL_KEY_W+ACL_FOLD_W-1:0] padded;
    logic [1:0][ACL_FOLD_W-1:0] folded;
    logic [1:0][ACL_AW-1:0] index;
    padded = {{ACL_FOLD_W{1'b0}}, key};
    folded = '0;
    for (int base = 0; base < ACL_KEY_W; base += ACL_FOLD_USED[0]) begin
      folded[0] ^= padded[base+:ACL_FOLD_W];
    end
    for (int base = 0; base < ACL_KEY_W; base += ACL_FOLD_USED[1]) begin
      folded[1][ACL_FOLD_USED[1]-1:0] ^= padded[base+:ACL_FOLD_USED[1]];
    end

    for (int w = 0; w < 2; w++) begin
      for (int j = 0; j < ACL_AW; j++) begin
        index[w][j] = ^(folded[w] & ACL_HASH_MATRIX[w][j]) ^ HASH_OFFSET[w][j];
      end
    end
    return index[way];
  endfunction

  function automatic logic [HOST_AW-1:0] host_hash(input logic [VRF_W-1:0] vrf,
                                                   input logic [ADDR_W-1:0] addr, input logic way);
    logic [HOST_AW-1:0] index;
    for (int j = 0; j < HOST_AW; j++) begin
      index[j] = ^({vrf, addr} & HOST_HASH_MATRIX[way][j]) ^ HASH_OFFSET[way][j];
    end
    return index;
  endfunction

  // Key bits kept by a tuple mask
  function automatic logic [ADDR_W-1:0] prefix_mask128(input logic [LEN_W-1:0] len);
    logic [ADDR_W-1:0] m;
    for (int i = 0; i < ADDR_W; i++) m[ADDR_W-1-i] = (i < int'(len));
    return m;
  endfunction

  function automatic logic [PORT_W-1:0] prefix_mask16(input logic [PORT_LEN_W-1:0] len);
    logic [PORT_W-1:0] m;
    for (int i = 0; i < 16; i++) m[15-i] = (i < int'(len));
    return m;
  endfunction

  function automatic acl_key_t acl_apply_mask(input acl_key_t key, input acl_mask_t mask);
    acl_key_t k;
    k.vrf   = mask.vrf_exact ? key.vrf : '0;
    k.fam   = key.fam;
    k.src   = key.src & prefix_mask128(mask.src_len);
    k.dst   = key.dst & prefix_mask128(mask.dst_len);
    k.sport = key.sport & prefix_mask16(mask.sport_len);
    k.dport = key.dport & prefix_mask16(mask.dport_len);
    k.proto = mask.proto_exact ? key.proto : '0;
    k.dscp  = mask.dscp_exact ? key.dscp : '0;
    return k;
  endfunction

  // Internal bitmap position of a prefix
  function automatic logic [IBM_POS_W-1:0] ibm_pos(input logic [DEPTH_W-1:0] depth,
                                                   input logic [STRIDE_W-1:0] nibble);
    unique case (depth)
      DEPTH_W'(1): return IBM_POS_W'(0) + IBM_POS_W'(nibble[3]);
      DEPTH_W'(2): return IBM_POS_W'(2) + IBM_POS_W'(nibble[3:2]);
      DEPTH_W'(3): return IBM_POS_W'(6) + IBM_POS_W'(nibble[3:1]);
      default: return IBM_POS_W'(14) + IBM_POS_W'(nibble);
    endcase
  endfunction

  function automatic logic [STRIDE_W-1:0] addr_nibble(input logic [ADDR_W-1:0] addr,
                                                      input int level);
    return addr[ADDR_W-1-STRIDE_W*level-:STRIDE_W];
  endfunction

endpackage
