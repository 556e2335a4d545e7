// One-move search of the long-prefix engine
//
// When both sets of a new /128 are full we look for a resident that one move
// to its set in the other bank would place. We hash the eight residents one a
// clock from the words the engine has already read, then read their other sets
// with four pipelined reads on every host table, and keep only a free and a bad
// bit per way. The first resident whose other set has a free way and no bad word
// is the answer, bank 0 first and then the lowest way.
module gbl_long_prefix_probe
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned SetWidth = (HostSets > 1) ? $clog2(HostSets) : 1,
    localparam int unsigned Ways = HostTables / 2,
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned ResidentWidth = $clog2(HostTables),
    localparam int unsigned HostWordWidth = $bits(gbl_host_way_t) + 1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                start_i,
    input  logic         [   HostTables-1:0][HostWordWidth-1:0] way_word_i,
    output gbl_mnt_req_t [   HostTables-1:0]                    host_req_o,
    input  logic         [   HostTables-1:0]                    host_gnt_i,
    input  gbl_mnt_rsp_t [   HostTables-1:0]                    host_rsp_i,
    output logic                                                done_o,
    output logic                                                found_o,
    output logic         [ResidentWidth-1:0]                    resident_o,
    output logic         [     SetWidth-1:0]                    target_set_o,
    output logic         [     WayWidth-1:0]                    target_way_o
);

  localparam int unsigned HostEntryWidth = HostWordWidth - 1;
  localparam int unsigned CountWidth = WayWidth + 1;

  typedef enum logic [1:0] {
    ProbeIdle,
    ProbeHash,
    ProbeRead,
    ProbeDone
  } probe_state_e;

  probe_state_e                                      state_q;
  probe_state_e                                      state_next;
  logic          [ResidentWidth-1:0]                 hash_idx_q;
  logic          [   HostTables-1:0][  SetWidth-1:0] other_set_q;
  logic          [   HostTables-1:0][CountWidth-1:0] issue_q;
  logic          [   HostTables-1:0][CountWidth-1:0] return_q;
  logic          [   HostTables-1:0][      Ways-1:0] other_free_q;
  logic          [   HostTables-1:0][      Ways-1:0] other_bad_q;
  logic                                              reads_done;

  // Other set of each resident; its parity and forwarding index are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  gbl_host_way_t                                     hash_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     SetWidth-1:0]                 hash_set0;
  logic          [     SetWidth-1:0]                 hash_set1;
  logic          [   HostTables-1:0]                 resident_bank;

  assign hash_entry = gbl_host_way_t'(way_word_i[hash_idx_q][HostEntryWidth-1:0]);

  gbl_host_hash u_hash (
      .vrf_i (hash_entry.vrf),
      .addr_i(hash_entry.addr),
      .set0_o(hash_set0),
      .set1_o(hash_set1)
  );

  for (genvar resident = 0; resident < HostTables; resident++) begin : g_resident_bank
    assign resident_bank[resident] = resident >= Ways;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_set_q <= '0;
    end else if (state_q == ProbeHash) begin
      other_set_q[hash_idx_q] <= resident_bank[hash_idx_q] ? hash_set0 : hash_set1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_idx_q <= '0;
    end else if (start_i) begin
      hash_idx_q <= '0;
    end else if (state_q == ProbeHash) begin
      hash_idx_q <= hash_idx_q + 1'b1;
    end
  end

  // Reads: table t holds way t mod Ways of the other sets of the residents in
  // the opposite bank, and read k of it is the set of that bank's resident k
  always_comb begin
    for (int table_idx = 0; table_idx < HostTables; table_idx++) begin
      host_req_o[table_idx] = '0;
      host_req_o[table_idx].valid = (state_q == ProbeRead) && (32'(issue_q[table_idx]) < Ways);
      host_req_o[table_idx].addr = MntAddrWidth'(other_set_q[{
        !resident_bank[table_idx], WayWidth'(issue_q[table_idx])
      }]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= '0;
      return_q     <= '0;
      other_free_q <= '0;
      other_bad_q  <= '0;
    end else if (start_i) begin
      issue_q      <= '0;
      return_q     <= '0;
      other_free_q <= '0;
      other_bad_q  <= '0;
    end else if (state_q == ProbeRead) begin
      for (int table_idx = 0; table_idx < HostTables; table_idx++) begin
        if (host_req_o[table_idx].valid && host_gnt_i[table_idx]) begin
          issue_q[table_idx] <= issue_q[table_idx] + 1'b1;
        end
        if (host_rsp_i[table_idx].rvalid) begin
          return_q[table_idx] <= return_q[table_idx] + 1'b1;
          other_free_q[{
            !resident_bank[table_idx], WayWidth'(return_q[table_idx])
          }][table_idx%Ways] <= !host_rsp_i[table_idx].rdata[HostEntryWidth-1];
          other_bad_q[{
            !resident_bank[table_idx], WayWidth'(return_q[table_idx])
          }][table_idx%Ways] <= ^host_rsp_i[table_idx].rdata[HostWordWidth-1:0];
        end
      end
    end
  end

  always_comb begin
    reads_done = 1'b1;
    for (int table_idx = 0; table_idx < HostTables; table_idx++) begin
      if (32'(return_q[table_idx]) != Ways) begin
        reads_done = 1'b0;
      end
    end
  end

  // Sequence
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ProbeIdle: begin
        if (start_i) begin
          state_next = ProbeHash;
        end
      end
      ProbeHash: begin
        if (32'(hash_idx_q) == HostTables - 1) begin
          state_next = ProbeRead;
        end
      end
      ProbeRead: begin
        if (reads_done) begin
          state_next = ProbeDone;
        end
      end
      ProbeDone: begin
        state_next = ProbeIdle;
      end
      default: state_next = ProbeIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ProbeIdle;
    end else begin
      state_q <= state_next;
    end
  end

  // First movable resident and the lowest free way of its other set
  always_comb begin
    found_o      = 1'b0;
    resident_o   = '0;
    target_set_o = '0;
    target_way_o = '0;
    for (int resident = HostTables - 1; resident >= 0; resident--) begin
      if ((other_free_q[resident] != '0) && (other_bad_q[resident] == '0)) begin
        found_o      = 1'b1;
        resident_o   = ResidentWidth'(resident);
        target_set_o = other_set_q[resident];
        for (int way = Ways - 1; way >= 0; way--) begin
          if (other_free_q[resident][way]) begin
            target_way_o = WayWidth'(way);
          end
        end
      end
    end
  end

  assign done_o = state_q == ProbeDone;

endmodule
