// Lookup request driver and result backpressure
// Tag arguments are int so that -1 can mean automatic
/* verilator lint_off WIDTHEXPAND */
module brl_tb_lookup_bfm
  import brl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic         req_valid,
    input  logic         req_ready,
    output logic [ 11:0] req_vrf,
    output logic         req_fam,
    output logic [127:0] req_dst,
    output logic [127:0] req_src,
    output logic [ 15:0] req_sport,
    output logic [ 15:0] req_dport,
    output logic [  7:0] req_proto,
    output logic [  5:0] req_dscp,
    output logic [ 15:0] req_tag,

    output logic res_ready
);

  int load_percent;
  int res_ready_percent;
  bit [15:0] next_tag;

  initial begin
    req_valid = 1'b0;
    req_vrf = '0;
    req_fam = 1'b0;
    req_dst = '0;
    req_src = '0;
    req_sport = '0;
    req_dport = '0;
    req_proto = '0;
    req_dscp = '0;
    req_tag = '0;
    res_ready = 1'b0;
    load_percent = 100;
    res_ready_percent = 100;
    next_tag = '0;
  end

  always @(posedge clk) res_ready <= ($urandom_range(99) < res_ready_percent);

  function automatic bit [15:0] take_tag();
    next_tag++;
    return next_tag;
  endfunction

  // Inputs change a little after the clock edge, with blocking assignments. The simulator
  // can drop the later of two nonblocking writes made across task calls in one time step.
  localparam realtime DRIVE_SKEW = 0.1ns;

  // Idle clocks before a request keep the offered load near load_percent
  task automatic lookup(input bit [11:0] vrf, input bit fam, input bit [127:0] dst,
                        input bit [127:0] src = '0, input bit [15:0] sport = '0,
                        input bit [15:0] dport = '0, input bit [7:0] proto = '0,
                        input bit [5:0] dscp = '0, input int tag = -1);
    #(DRIVE_SKEW);
    while ($urandom_range(
        99
    ) >= load_percent) begin
      req_valid = 1'b0;
      @(posedge clk);
      #(DRIVE_SKEW);
    end
    req_valid = 1'b1;
    req_vrf   = vrf;
    req_fam   = fam;
    req_dst   = dst;
    req_src   = src;
    req_sport = sport;
    req_dport = dport;
    req_proto = proto;
    req_dscp  = dscp;
    req_tag   = (tag < 0) ? take_tag() : 16'(tag);
    do @(posedge clk); while (!req_ready && rst_n);
    #(DRIVE_SKEW);
    req_valid = 1'b0;
  endtask

  task automatic lookup_key(input acl_key_t key, input int tag = -1);
    lookup(key.vrf, key.fam, key.dst, key.src, key.sport, key.dport, key.proto, key.dscp, tag);
  endtask

endmodule
