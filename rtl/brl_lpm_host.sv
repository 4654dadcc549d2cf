// IPv6 /128 routes in the two host ways for brl_lpm_upd. The walk tells us
// which entries match and which are free, and an add or delete then re-reads
// its bucket and writes it back with one entry changed. When both buckets are
// full we search one cuckoo path of at most MOVE_BOUND moves, keeping only the
// bucket index and slot of every step, and then run the moves from the free end
// back to the new entry, re-reading each bucket and writing every entry into
// its new bucket before its old copy is overwritten.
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
    H_DECIDE,
    H_FETCH,
    H_FETCH_DATA,
    H_WRITE,
    H_SEARCH_READ,
    H_SEARCH_DATA,
    H_EVAL,
    H_PICK,
    H_CHECK,
    H_MOVE_WRITE,
    H_BUCKET_READ,
    H_BUCKET_DATA,
    H_ENTRY_READ,
    H_ENTRY_DATA,
    H_DONE
  } host_state_e;

  typedef enum logic [1:0] {
    PUT_CLEAR,
    PUT_NEW,
    PUT_MOVED
  } put_e;

  host_state_e state_q;

  function automatic logic [SLOT_W-1:0] first_slot(input logic [HOST_ENTRIES-1:0] hits);
    for (int i = 0; i < HOST_ENTRIES; i++) begin
      if (hits[i]) begin
        return SLOT_W'(i);
      end
    end
    return '0;
  endfunction

  // Matches and free entries of both walk buckets
  logic [HOST_WAYS-1:0][HOST_ENTRIES-1:0] match_q;
  logic [HOST_WAYS-1:0][HOST_ENTRIES-1:0] free_q;
  logic [HOST_WAYS-1:0][     HOST_AW-1:0] walk_addr_q;

  always_ff @(posedge clk) begin
    if (pipe_lpmupd_walk_host_valid) begin
      walk_addr_q <= pipe_lpmupd_walk_host.addr;
      for (int way = 0; way < HOST_WAYS; way++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          match_q[way][e] <= pipe_lpmupd_walk_host.bucket[way][e].valid &&
              pipe_lpmupd_walk_host.bucket[way][e].vrf == cmd_vrf &&
              pipe_lpmupd_walk_host.bucket[way][e].addr == cmd_pfx;
          free_q[way][e] <= !pipe_lpmupd_walk_host.bucket[way][e].valid;
        end
      end
    end
  end

  // Bucket being rewritten, and the entry moved into it
  host_bucket_t                                 bucket_q;
  host_entry_t                                  entry_q;
  host_bucket_t                                 read_bucket;

  // Path of the cuckoo search
  logic                                         start_way_q;
  logic         [      MOVE_W-1:0]              moves_q;
  logic         [      MOVE_W-1:0]              exec_q;
  logic         [      SLOT_W-1:0]              cand_q;
  logic         [      SLOT_W-1:0]              tries_q;
  logic         [      SLOT_W-1:0]              rotate_q;
  logic         [     HOST_AW-1:0]              alt_idx_q;
  logic         [      SLOT_W-1:0]              free_slot_q;
  logic         [    MOVE_BOUND:0][HOST_AW-1:0] path_idx_q;
  logic         [  MOVE_BOUND-1:0][ SLOT_W-1:0] path_slot_q;

  logic                                         cur_way;
  logic                                         exec_way;
  logic                                         alt_visited;
  logic         [HOST_ENTRIES-1:0]              cur_free;
  logic         [       VRF_W-1:0]              cand_vrf;
  logic         [      ADDR_W-1:0]              cand_addr;
  logic         [     HOST_AW-1:0]              alt_idx;

  assign cur_way   = start_way_q ^ moves_q[0];
  assign exec_way  = start_way_q ^ exec_q[0];
  assign cand_vrf  = bucket_q[cand_q].vrf;
  assign cand_addr = bucket_q[cand_q].addr;

  always_comb begin
    for (int e = 0; e < HOST_ENTRIES; e++) begin
      cur_free[e] = !bucket_q[e].valid;
    end
  end

  // Alternate bucket of the candidate, in the other way
  assign alt_idx = host_hash(cand_vrf, cand_addr, !cur_way);

  // Buckets already on the path, or the new entry's own bucket in that way
  always_comb begin
    alt_visited = alt_idx_q == walk_addr_q[!cur_way];
    for (int i = 1; i <= MOVE_BOUND; i++) begin
      if (MOVE_W'(i) <= moves_q && (start_way_q ^ i[0]) != cur_way && path_idx_q[i] == alt_idx_q) begin
        alt_visited = 1'b1;
      end
    end
  end

  // Bank request, one at a time
  logic                       req_valid_q;
  logic                       req_way_q;
  logic                       req_we_q;
  logic         [HOST_AW-1:0] req_addr_q;
  logic         [ SLOT_W-1:0] put_slot_q;
  put_e                       put_q;
  logic                       req_grant;
  host_entry_t                new_entry;
  host_entry_t                put_entry;
  host_bucket_t               write_bucket;

  assign req_grant   = req_valid_q && host_grant[req_way_q];
  assign read_bucket = pipe_upd_host_rdata[req_way_q];

  always_comb begin
    new_entry       = '0;
    new_entry.valid = 1'b1;
    new_entry.vrf   = cmd_vrf;
    new_entry.addr  = cmd_pfx;
    new_entry.nh    = cmd_nh;

    unique case (put_q)
      PUT_NEW:   put_entry = new_entry;
      PUT_MOVED: put_entry = entry_q;
      default:   put_entry = '0;
    endcase
    write_bucket             = bucket_q;
    write_bucket[put_slot_q] = put_entry;

    for (int way = 0; way < HOST_WAYS; way++) begin
      host_valid[way]     = req_valid_q && (req_way_q == way[0]);
      host_acc[way].we    = req_we_q;
      host_acc[way].addr  = req_addr_q;
      host_acc[way].wdata = write_bucket;
    end
  end

  // Move of path step exec_q into its bucket
  logic [SLOT_W-1:0] move_slot;

  assign move_slot = (exec_q == moves_q) ? free_slot_q : path_slot_q[(MOVE_W-1)'(exec_q)];

  // Plain add or delete
  logic              plain_way;
  logic [SLOT_W-1:0] plain_slot;

  always_comb begin
    if (cmd_del) begin
      plain_way  = match_q[0] == '0;
      plain_slot = first_slot(match_q[plain_way]);
    end else begin
      plain_way  = free_q[0] == '0;
      plain_slot = first_slot(free_q[plain_way]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == H_FETCH_DATA || state_q == H_SEARCH_DATA || state_q == H_BUCKET_DATA) begin
      bucket_q <= read_bucket;
    end
    if (state_q == H_ENTRY_DATA) begin
      entry_q <= read_bucket[path_slot_q[(MOVE_W-1)'(exec_q-1'b1)]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= H_IDLE;
      req_valid_q <= 1'b0;
      req_way_q   <= 1'b0;
      req_we_q    <= 1'b0;
      req_addr_q  <= '0;
      put_slot_q  <= '0;
      put_q       <= PUT_CLEAR;
      free_slot_q <= '0;
      alt_idx_q   <= '0;
      path_idx_q  <= '0;
      path_slot_q <= '0;
      host_done   <= 1'b0;
      host_status <= STATUS_OK;
      rotate_q    <= '0;
      start_way_q <= 1'b0;
      moves_q     <= '0;
      exec_q      <= '0;
      cand_q      <= '0;
      tries_q     <= '0;
    end else begin
      host_done <= 1'b0;
      if (req_grant) begin
        req_valid_q <= 1'b0;
      end

      unique case (state_q)
        H_IDLE: begin
          if (host_start) begin
            state_q <= H_DECIDE;
          end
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
            req_valid_q <= 1'b1;
            req_way_q   <= plain_way;
            req_we_q    <= 1'b0;
            req_addr_q  <= walk_addr_q[plain_way];
            put_slot_q  <= plain_slot;
            put_q       <= cmd_del ? PUT_CLEAR : PUT_NEW;
            state_q     <= H_FETCH;
          end else begin
            path_idx_q[0] <= walk_addr_q[0];
            req_valid_q   <= 1'b1;
            req_way_q     <= 1'b0;
            req_we_q      <= 1'b0;
            req_addr_q    <= walk_addr_q[0];
            state_q       <= H_SEARCH_READ;
          end
        end

        // Plain add or delete
        H_FETCH: begin
          if (req_grant) begin
            state_q <= H_FETCH_DATA;
          end
        end

        H_FETCH_DATA: begin
          req_valid_q <= 1'b1;
          req_we_q    <= 1'b1;
          state_q     <= H_WRITE;
        end

        H_WRITE: begin
          if (req_grant) begin
            host_status <= STATUS_OK;
            state_q     <= H_DONE;
          end
        end

        // Path search
        H_SEARCH_READ: begin
          if (req_grant) begin
            state_q <= H_SEARCH_DATA;
          end
        end

        H_SEARCH_DATA: begin
          state_q <= H_EVAL;
        end

        H_EVAL: begin
          tries_q <= '0;
          if (cur_free != '0 && moves_q != '0) begin
            free_slot_q <= first_slot(cur_free);
            exec_q      <= moves_q;
            req_valid_q <= 1'b1;
            req_way_q   <= !cur_way;
            req_we_q    <= 1'b0;
            req_addr_q  <= path_idx_q[moves_q-1'b1];
            state_q     <= H_ENTRY_READ;
          end else if (moves_q == MOVE_W'(MOVE_BOUND)) begin
            host_status <= STATUS_TABLE_FULL;
            state_q     <= H_DONE;
          end else begin
            state_q <= H_PICK;
          end
        end

        H_PICK: begin
          alt_idx_q <= alt_idx;
          state_q   <= H_CHECK;
        end

        H_CHECK: begin
          if (!alt_visited) begin
            path_idx_q[moves_q+1'b1]         <= alt_idx_q;
            path_slot_q[moves_q[MOVE_W-2:0]] <= cand_q;
            moves_q                          <= moves_q + 1'b1;
            req_valid_q                      <= 1'b1;
            req_way_q                        <= !cur_way;
            req_we_q                         <= 1'b0;
            req_addr_q                       <= alt_idx_q;
            state_q                          <= H_SEARCH_READ;
          end else if (tries_q != SLOT_W'(HOST_ENTRIES - 1)) begin
            tries_q <= tries_q + 1'b1;
            cand_q  <= cand_q + 1'b1;
            state_q <= H_PICK;
          end else if (moves_q == '0 && !start_way_q) begin
            // Dead end in the way-0 bucket, retry from way 1
            start_way_q   <= 1'b1;
            tries_q       <= '0;
            path_idx_q[0] <= walk_addr_q[1];
            req_valid_q   <= 1'b1;
            req_way_q     <= 1'b1;
            req_we_q      <= 1'b0;
            req_addr_q    <= walk_addr_q[1];
            state_q       <= H_SEARCH_READ;
          end else begin
            host_status <= STATUS_TABLE_FULL;
            state_q     <= H_DONE;
          end
        end

        // Moves, from the free end back to the new entry. The bucket of the
        // step is in bucket_q, and the entry moving into it in entry_q.
        H_MOVE_WRITE: begin
          if (req_grant) begin
            if (exec_q == '0) begin
              host_status <= STATUS_OK;
              state_q     <= H_DONE;
            end else begin
              exec_q      <= exec_q - 1'b1;
              req_valid_q <= 1'b1;
              req_way_q   <= !exec_way;
              req_we_q    <= 1'b0;
              req_addr_q  <= path_idx_q[exec_q-1'b1];
              state_q     <= H_BUCKET_READ;
            end
          end
        end

        H_BUCKET_READ: begin
          if (req_grant) begin
            state_q <= H_BUCKET_DATA;
          end
        end

        H_BUCKET_DATA: begin
          req_valid_q <= 1'b1;
          req_we_q    <= exec_q == '0;
          if (exec_q == '0) begin
            req_way_q  <= exec_way;
            req_addr_q <= path_idx_q[0];
            put_slot_q <= path_slot_q[0];
            put_q      <= PUT_NEW;
            state_q    <= H_MOVE_WRITE;
          end else begin
            req_way_q  <= !exec_way;
            req_addr_q <= path_idx_q[exec_q-1'b1];
            state_q    <= H_ENTRY_READ;
          end
        end

        H_ENTRY_READ: begin
          if (req_grant) begin
            state_q <= H_ENTRY_DATA;
          end
        end

        H_ENTRY_DATA: begin
          req_valid_q <= 1'b1;
          req_we_q    <= 1'b1;
          req_way_q   <= exec_way;
          req_addr_q  <= path_idx_q[exec_q];
          put_slot_q  <= move_slot;
          put_q       <= PUT_MOVED;
          state_q     <= H_MOVE_WRITE;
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
