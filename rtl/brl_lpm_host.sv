// IPv6 /128 routes in the two host ways for brl_lpm_upd. An add goes to a free
// entry of either bucket the walk read, and when both are full we follow one
// cuckoo path of at most MOVE_BOUND moves, one bucket read per step, before
// touching anything. Moves then run from the free end back to the new entry,
// each writing the entry into its new bucket before its old copy is replaced.
module brl_lpm_host
  import brl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk report
    input logic       pipe_lpmupd_walk_host_valid,
    input walk_host_t pipe_lpmupd_walk_host,

    // Command
    input  logic                 host_start,
    input  logic                 cmd_del,
    input  logic    [ VRF_W-1:0] cmd_vrf,
    input  logic    [ADDR_W-1:0] cmd_pfx,
    input  logic    [  NH_W-1:0] cmd_nh,
    output logic                 host_done,
    output status_e              host_status,

    // Host way accesses
    output logic         [HOST_WAYS-1:0] host_valid,
    output host_acc_t    [HOST_WAYS-1:0] host_acc,
    input  logic         [HOST_WAYS-1:0] host_grant,
    input  host_bucket_t [HOST_WAYS-1:0] pipe_upd_host_rdata
);

  localparam int SLOT_W = $clog2(HOST_ENTRIES);
  localparam int MOVE_W = $clog2(MOVE_BOUND + 1);

  typedef enum logic [3:0] {
    H_IDLE,
    H_SCAN,
    H_DECIDE,
    H_WRITE,
    H_PICK,
    H_HASH,
    H_CHECK,
    H_READ,
    H_RDATA,
    H_EVAL,
    H_BUILD,
    H_EXEC_WRITE,
    H_EXEC_READ,
    H_EXEC_RDATA,
    H_DONE
  } host_state_e;

  host_state_e state_q;

  walk_host_t  walk_q;
  host_entry_t new_entry;

  always_ff @(posedge clk) begin
    if (pipe_lpmupd_walk_host_valid) begin
      walk_q <= pipe_lpmupd_walk_host;
    end
  end

  always_comb begin
    new_entry       = '0;
    new_entry.valid = 1'b1;
    new_entry.vrf   = cmd_vrf;
    new_entry.addr  = cmd_pfx;
    new_entry.nh    = cmd_nh;
  end

  function automatic logic [SLOT_W-1:0] first_slot(input logic [HOST_ENTRIES-1:0] hits);
    for (int i = 0; i < HOST_ENTRIES; i++) begin
      if (hits[i]) begin
        return SLOT_W'(i);
      end
    end
    return '0;
  endfunction

  // Matches and free entries in both walk buckets
  logic [HOST_WAYS-1:0][HOST_ENTRIES-1:0] match_q;
  logic [HOST_WAYS-1:0][HOST_ENTRIES-1:0] free_q;

  always_ff @(posedge clk) begin
    if (state_q == H_SCAN) begin
      for (int way = 0; way < HOST_WAYS; way++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          match_q[way][e] <= walk_q.bucket[way][e].valid && walk_q.bucket[way][e].vrf == cmd_vrf &&
              walk_q.bucket[way][e].addr == cmd_pfx;
          free_q[way][e] <= !walk_q.bucket[way][e].valid;
        end
      end
    end
  end

  // Search and move state
  logic                                         start_way_q;
  logic         [      MOVE_W-1:0]              moves_q;
  logic         [      MOVE_W-1:0]              exec_q;
  logic         [      SLOT_W-1:0]              cand_q;
  logic         [      SLOT_W-1:0]              tries_q;
  logic         [      SLOT_W-1:0]              rotate_q;
  host_entry_t                                  cand_entry_q;
  logic         [     HOST_AW-1:0]              alt_idx_q;
  host_bucket_t                                 cur_bucket_q;
  logic         [      SLOT_W-1:0]              free_slot_q;
  logic         [    MOVE_BOUND:0][HOST_AW-1:0] path_idx_q;
  logic         [  MOVE_BOUND-1:0][ SLOT_W-1:0] path_slot_q;
  host_entry_t  [  MOVE_BOUND-1:0]              path_entry_q;

  logic                                         cur_way;
  logic                                         exec_way;
  logic                                         alt_visited;
  logic         [HOST_ENTRIES-1:0]              cur_free;
  logic         [     HOST_AW-1:0]              alt_hash0;
  logic         [     HOST_AW-1:0]              alt_hash1;

  assign cur_way  = start_way_q ^ moves_q[0];
  assign exec_way = start_way_q ^ exec_q[0];

  always_comb begin
    for (int e = 0; e < HOST_ENTRIES; e++) begin
      cur_free[e] = !cur_bucket_q[e].valid;
    end
  end

  // Alternate bucket of the candidate, in the other way
  assign alt_hash0 = host_hash(cand_entry_q.vrf, cand_entry_q.addr, 1'b0);
  assign alt_hash1 = host_hash(cand_entry_q.vrf, cand_entry_q.addr, 1'b1);

  // Buckets already on the path, or either bucket of the new entry
  always_comb begin
    alt_visited = cur_way ? (alt_idx_q == walk_q.addr[0]) : (alt_idx_q == walk_q.addr[1]);
    for (int i = 1; i <= MOVE_BOUND; i++) begin
      if (MOVE_W'(i) <= moves_q && (start_way_q ^ i[0]) != cur_way && path_idx_q[i] == alt_idx_q) begin
        alt_visited = 1'b1;
      end
    end
  end

  // Bank request
  logic      req_valid_q;
  logic      req_way_q;
  host_acc_t req_acc_q;
  logic      req_grant;

  assign req_grant = req_valid_q && host_grant[req_way_q];

  always_comb begin
    for (int way = 0; way < HOST_WAYS; way++) begin
      host_valid[way] = req_valid_q && (req_way_q == way[0]);
      host_acc[way]   = req_acc_q;
    end
  end

  // Bucket written by a move
  host_bucket_t exec_bucket;
  logic [SLOT_W-1:0] exec_slot;

  always_comb begin
    exec_slot   = (exec_q == moves_q) ? free_slot_q : path_slot_q[(MOVE_W-1)'(exec_q)];
    exec_bucket = cur_bucket_q;
    if (exec_q == '0) begin
      exec_bucket[exec_slot] = new_entry;
    end else begin
      exec_bucket[exec_slot] = path_entry_q[(MOVE_W-1)'(exec_q-1'b1)];
    end
  end

  // Entry written by a plain add or delete
  logic         decide_way;
  host_bucket_t decide_bucket;

  always_comb begin
    if (cmd_del) begin
      decide_way    = match_q[0] == '0;
      decide_bucket = walk_q.bucket[decide_way];
      decide_bucket[first_slot(match_q[decide_way])] = '0;
    end else begin
      decide_way    = free_q[0] == '0;
      decide_bucket = walk_q.bucket[decide_way];
      decide_bucket[first_slot(free_q[decide_way])] = new_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= H_IDLE;
      req_way_q    <= 1'b0;
      req_acc_q    <= '0;
      free_slot_q  <= '0;
      cand_entry_q <= '0;
      alt_idx_q    <= '0;
      cur_bucket_q <= '0;
      path_idx_q   <= '0;
      path_slot_q  <= '0;
      path_entry_q <= '0;
      req_valid_q  <= 1'b0;
      host_done    <= 1'b0;
      host_status  <= STATUS_OK;
      rotate_q     <= '0;
      start_way_q  <= 1'b0;
      moves_q      <= '0;
      exec_q       <= '0;
      cand_q       <= '0;
      tries_q      <= '0;
    end else begin
      host_done <= 1'b0;
      if (req_grant) begin
        req_valid_q <= 1'b0;
      end

      unique case (state_q)
        H_IDLE: begin
          if (host_start) begin
            state_q <= H_SCAN;
          end
        end

        H_SCAN: begin
          state_q <= H_DECIDE;
        end

        H_DECIDE: begin
          start_way_q <= 1'b0;
          moves_q     <= '0;
          tries_q     <= '0;
          cand_q      <= rotate_q;
          rotate_q    <= rotate_q + 1'b1;
          if (cmd_del && match_q == '0) begin
            host_status <= STATUS_NOT_FOUND;
            state_q     <= H_DONE;
          end else if (!cmd_del && match_q != '0) begin
            host_status <= STATUS_DUPLICATE;
            state_q     <= H_DONE;
          end else if (cmd_del || free_q != '0) begin
            req_valid_q     <= 1'b1;
            req_way_q       <= decide_way;
            req_acc_q.we    <= 1'b1;
            req_acc_q.addr  <= walk_q.addr[decide_way];
            req_acc_q.wdata <= decide_bucket;
            state_q         <= H_WRITE;
          end else begin
            cur_bucket_q  <= walk_q.bucket[0];
            path_idx_q[0] <= walk_q.addr[0];
            state_q       <= H_PICK;
          end
        end

        H_WRITE: begin
          if (req_grant) begin
            host_status <= STATUS_OK;
            state_q     <= H_DONE;
          end
        end

        // Path search
        H_PICK: begin
          cand_entry_q <= cur_bucket_q[cand_q];
          state_q      <= H_HASH;
        end

        H_HASH: begin
          alt_idx_q <= cur_way ? alt_hash0 : alt_hash1;
          state_q   <= H_CHECK;
        end

        H_CHECK: begin
          if (!alt_visited) begin
            path_idx_q[moves_q+1'b1]          <= alt_idx_q;
            path_slot_q[moves_q[MOVE_W-2:0]]  <= cand_q;
            path_entry_q[moves_q[MOVE_W-2:0]] <= cand_entry_q;
            moves_q                           <= moves_q + 1'b1;
            req_valid_q                       <= 1'b1;
            req_way_q                         <= ~cur_way;
            req_acc_q                         <= '0;
            req_acc_q.addr                    <= alt_idx_q;
            state_q                           <= H_READ;
          end else if (tries_q != SLOT_W'(HOST_ENTRIES - 1)) begin
            tries_q <= tries_q + 1'b1;
            cand_q  <= cand_q + 1'b1;
            state_q <= H_PICK;
          end else if (moves_q == '0 && !start_way_q) begin
            // Dead end in the way-0 bucket, retry from way 1
            start_way_q   <= 1'b1;
            tries_q       <= '0;
            cur_bucket_q  <= walk_q.bucket[1];
            path_idx_q[0] <= walk_q.addr[1];
            state_q       <= H_PICK;
          end else begin
            host_status <= STATUS_TABLE_FULL;
            state_q     <= H_DONE;
          end
        end

        H_READ: begin
          if (req_grant) begin
            state_q <= H_RDATA;
          end
        end

        H_RDATA: begin
          cur_bucket_q <= pipe_upd_host_rdata[req_way_q];
          state_q      <= H_EVAL;
        end

        H_EVAL: begin
          tries_q <= '0;
          if (cur_free != '0) begin
            free_slot_q <= first_slot(cur_free);
            exec_q      <= moves_q;
            state_q     <= H_BUILD;
          end else if (moves_q == MOVE_W'(MOVE_BOUND)) begin
            host_status <= STATUS_TABLE_FULL;
            state_q     <= H_DONE;
          end else begin
            state_q <= H_PICK;
          end
        end

        // Moves, from the free end back to the new entry
        H_BUILD: begin
          req_valid_q     <= 1'b1;
          req_way_q       <= exec_way;
          req_acc_q.we    <= 1'b1;
          req_acc_q.addr  <= path_idx_q[exec_q];
          req_acc_q.wdata <= exec_bucket;
          state_q         <= H_EXEC_WRITE;
        end

        H_EXEC_WRITE: begin
          if (req_grant) begin
            if (exec_q == '0) begin
              host_status <= STATUS_OK;
              state_q     <= H_DONE;
            end else begin
              exec_q         <= exec_q - 1'b1;
              req_valid_q    <= 1'b1;
              req_way_q      <= ~exec_way;
              req_acc_q      <= '0;
              req_acc_q.addr <= path_idx_q[exec_q-1'b1];
              state_q        <= H_EXEC_READ;
            end
          end
        end

        H_EXEC_READ: begin
          if (req_grant) begin
            state_q <= H_EXEC_RDATA;
          end
        end

        H_EXEC_RDATA: begin
          cur_bucket_q <= pipe_upd_host_rdata[req_way_q];
          state_q      <= H_BUILD;
        end

        H_DONE: begin
          host_done <= 1'b1;
          state_q   <= H_IDLE;
        end

        default: state_q <= H_IDLE;
      endcase
    end
  end

endmodule
