// Update engine of the long-prefix unit
//
// We run one route command at a time. A command first reads the route's two
// host sets (for a /128) and streams every ternary entry through the ternary
// port, then decides from those words and makes its writes through the engine
// requester of each table. When both sets of a new /128 are full we first look
// for a resident that one move places, and only when there is none do we walk
// a cuckoo path of at most MaxMoves residents, each moving to its set in the
// other bank. A path is written backwards from the free way, so that every copy
// is written before the word that held the old one is overwritten.
//
// A lookup reads all eight ways in one clock, and an engine write is granted
// only in a clock in which no lookup reads the host table, so a lookup always
// sees the table as it stands between two of our writes. In every such state
// each resident on the path has its old copy, its new copy or both, so a key
// can never find neither copy.
module gbl_long_prefix_engine
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned SetWidth = (HostSets > 1) ? $clog2(HostSets) : 1,
    localparam int unsigned TernaryIdxWidth = (TernaryEntries > 1) ? $clog2(TernaryEntries) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               cmd_valid_i,
    output logic                               cmd_ready_o,
    input  gbl_eng_cmd_t                       cmd_i,
    output logic                               cpl_valid_o,
    input  logic                               cpl_ready_i,
    output gbl_eng_cpl_t                       cpl_o,
    input  logic         [DrainCountWidth-1:0] admit_count_i,
    output gbl_mnt_req_t [     HostTables-1:0] host_req_o,
    input  logic         [     HostTables-1:0] host_gnt_i,
    input  gbl_mnt_rsp_t [     HostTables-1:0] host_rsp_i,
    output gbl_mnt_req_t                       ternary_req_o,
    input  logic                               ternary_gnt_i,
    input  gbl_mnt_rsp_t                       ternary_rsp_i,
    output gbl_perr_t                          perr_o
);

  // Longest cuckoo path; a /128 that needs more goes to the ternary table
  localparam int unsigned MaxMoves = 8;

  localparam int unsigned Ways = HostTables / 2;
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned TableIdx = $clog2(HostTables + 1);
  localparam int unsigned ResidentWidth = $clog2(HostTables);
  localparam int unsigned WriteRowWidth = (SetWidth > TernaryIdxWidth) ? SetWidth : TernaryIdxWidth;
  localparam int unsigned TernaryCountWidth = $clog2(TernaryEntries + 1);
  localparam int unsigned HostEntryWidth = $bits(gbl_host_way_t);
  localparam int unsigned HostWordWidth = HostEntryWidth + 1;
  localparam int unsigned TernaryEntryWidth = $bits(gbl_ternary_t);
  localparam int unsigned TernaryWordWidth = TernaryEntryWidth + 1;
  localparam int unsigned WriteWidth = (HostWordWidth > TernaryWordWidth) ?
      HostWordWidth : TernaryWordWidth;
  localparam logic [TableIdx-1:0] TernaryTable = TableIdx'(HostTables);

  typedef enum logic [3:0] {
    EngIdle,
    EngHash,
    EngRead,
    EngDecide,
    EngProbe,
    EngWalkHash,
    EngWalkRead,
    EngWalkPick,
    EngMoveLoad,
    EngWrite,
    EngDone
  } eng_state_e;

  eng_state_e                        state_q;
  eng_state_e                        state_next;

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  logic                              cmd_accept;
  logic       [        VrfWidth-1:0] cmd_vrf;
  logic       [       AddrWidth-1:0] cmd_addr;
  logic       [        VrfWidth-1:0] vrf_q;
  logic       [        LenWidth-1:0] len_q;
  logic       [       AddrWidth-1:0] mask_q;
  logic       [       AddrWidth-1:0] addr_q;
  logic                              range_bad_q;
  logic                              is_host;
  logic                              is_add;
  logic                              is_modify;
  logic                              is_prune;
  logic       [   HostWordWidth-1:0] host_word;
  logic       [TernaryWordWidth-1:0] ternary_word;

  logic                              eng_idle;

  assign eng_idle = state_q == EngIdle;

  gbl_long_prefix_cmd u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .idle_i        (eng_idle),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .cmd_accept_o  (cmd_accept),
      .cmd_vrf_o     (cmd_vrf),
      .cmd_addr_o    (cmd_addr),
      .vrf_o         (vrf_q),
      .len_o         (len_q),
      .mask_o        (mask_q),
      .addr_o        (addr_q),
      .range_bad_o   (range_bad_q),
      .is_host_o     (is_host),
      .is_add_o      (is_add),
      .is_modify_o   (is_modify),
      .is_prune_o    (is_prune),
      .host_word_o   (host_word),
      .ternary_word_o(ternary_word)
  );

  // ---------------------------------------------------------------------------
  // Set hash of the command's route or a resident
  // ---------------------------------------------------------------------------

  logic [ VrfWidth-1:0]               hash_vrf_q;
  logic [AddrWidth-1:0]               hash_addr_q;
  logic [          1:0][SetWidth-1:0] hash_set;
  logic                               hash_load;
  logic [ VrfWidth-1:0]               hash_vrf_next;
  logic [AddrWidth-1:0]               hash_addr_next;

  gbl_host_hash u_hash (
      .vrf_i (hash_vrf_q),
      .addr_i(hash_addr_q),
      .set0_o(hash_set[0]),
      .set1_o(hash_set[1])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_vrf_q  <= '0;
      hash_addr_q <= '0;
    end else if (hash_load) begin
      hash_vrf_q  <= hash_vrf_next;
      hash_addr_q <= hash_addr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  logic [                  1:0][     SetWidth-1:0] set_q;
  logic                                            host_reading;
  logic [       HostTables-1:0]                    read_start;
  logic [       HostTables-1:0]                    read_pend;
  logic                                            read_busy;
  logic [       HostTables-1:0][HostWordWidth-1:0] way_word;
  logic [       HostTables-1:0]                    way_valid;
  logic [       HostTables-1:0]                    way_bad;
  logic [                  1:0][       WayWidth:0] bank_count;
  logic [                  1:0]                    bank_free;
  logic [                  1:0][     WayWidth-1:0] bank_free_way;
  logic                                            host_found;
  logic [         TableIdx-1:0]                    host_found_table;
  logic                                            host_bad;
  logic [         TableIdx-1:0]                    host_bad_table;
  logic                                            scan_start;
  logic                                            scan_req;
  logic [TernaryCountWidth-1:0]                    scan_addr;
  logic                                            scan_done;
  logic                                            scan_found;
  logic [  TernaryIdxWidth-1:0]                    scan_found_idx;
  logic                                            scan_free;
  logic [  TernaryIdxWidth-1:0]                    scan_free_idx;
  logic                                            scan_bad;
  logic [  TernaryIdxWidth-1:0]                    scan_bad_idx;

  logic                                            scanning;

  assign host_reading = (state_q == EngRead) || (state_q == EngWalkRead);
  assign scanning     = state_q == EngRead;

  gbl_long_prefix_reader u_reader (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .vrf_i             (vrf_q),
      .len_i             (len_q),
      .mask_i            (mask_q),
      .addr_i            (addr_q),
      .read_start_i      (read_start),
      .read_active_i     (host_reading),
      .host_gnt_i        (host_gnt_i),
      .host_rsp_i        (host_rsp_i),
      .read_pend_o       (read_pend),
      .read_busy_o       (read_busy),
      .way_word_o        (way_word),
      .way_valid_o       (way_valid),
      .way_bad_o         (way_bad),
      .bank_count_o      (bank_count),
      .bank_free_o       (bank_free),
      .bank_free_way_o   (bank_free_way),
      .host_found_o      (host_found),
      .host_found_table_o(host_found_table),
      .host_bad_o        (host_bad),
      .host_bad_table_o  (host_bad_table),
      .scan_start_i      (scan_start),
      .scan_active_i     (scanning),
      .ternary_gnt_i     (ternary_gnt_i),
      .ternary_rsp_i     (ternary_rsp_i),
      .scan_req_o        (scan_req),
      .scan_addr_o       (scan_addr),
      .scan_done_o       (scan_done),
      .scan_found_o      (scan_found),
      .scan_found_idx_o  (scan_found_idx),
      .scan_free_o       (scan_free),
      .scan_free_idx_o   (scan_free_idx),
      .scan_bad_o        (scan_bad),
      .scan_bad_idx_o    (scan_bad_idx)
  );

  // ---------------------------------------------------------------------------
  // One-move search and cuckoo walk
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t [   HostTables-1:0] probe_req;
  logic                             probe_start;
  logic                             probe_done;
  logic                             probe_found;
  logic         [ResidentWidth-1:0] probe_resident;
  logic         [     SetWidth-1:0] probe_set;
  logic         [     WayWidth-1:0] probe_way;

  gbl_long_prefix_probe u_probe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (probe_start),
      .way_word_i  (way_word),
      .host_req_o  (probe_req),
      .host_gnt_i  (host_gnt_i),
      .host_rsp_i  (host_rsp_i),
      .done_o      (probe_done),
      .found_o     (probe_found),
      .resident_o  (probe_resident),
      .target_set_o(probe_set),
      .target_way_o(probe_way)
  );

  logic                          walk_load;
  logic                          walk_bank_next;
  logic                          walk_bank_q;
  logic      [     SetWidth-1:0] walk_set_q;
  logic                          walk_free;
  logic      [     WayWidth-1:0] walk_free_way;
  logic                          walk_bad_any;
  gbl_perr_t                     walk_perr;
  logic                          walk_victim_ok;
  logic      [     WayWidth-1:0] walk_victim_way;
  logic                          walk_start_bank;
  logic      [     WayWidth-1:0] walk_start_way;
  logic                          path_clear;
  logic                          path_push;
  logic                          push_bank;
  logic      [     SetWidth-1:0] push_set;
  logic      [     WayWidth-1:0] push_way;
  logic      [HostWordWidth-1:0] push_word;
  logic                          path_full;
  logic                          path_last_bank;
  logic                          free_load;
  logic                          free_bank_next;
  logic      [     SetWidth-1:0] free_set_next;
  logic      [     WayWidth-1:0] free_way_next;
  logic                          move_load;
  logic                          move_step;
  logic                          move_last;
  logic                          move_bank;
  logic      [     SetWidth-1:0] move_set;
  logic      [     WayWidth-1:0] move_way;
  logic      [HostWordWidth-1:0] move_word;

  gbl_long_prefix_walk #(
      .MaxMoves(MaxMoves)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .way_valid_i      (way_valid),
      .way_bad_i        (way_bad),
      .start_bank_o     (walk_start_bank),
      .start_way_o      (walk_start_way),
      .walk_load_i      (walk_load),
      .walk_bank_i      (walk_bank_next),
      .walk_set_i       (hash_set[walk_bank_next]),
      .walk_bank_o      (walk_bank_q),
      .walk_set_o       (walk_set_q),
      .walk_free_o      (walk_free),
      .walk_free_way_o  (walk_free_way),
      .walk_bad_any_o   (walk_bad_any),
      .walk_perr_o      (walk_perr),
      .walk_victim_ok_o (walk_victim_ok),
      .walk_victim_way_o(walk_victim_way),
      .path_clear_i     (path_clear),
      .path_push_i      (path_push),
      .push_bank_i      (push_bank),
      .push_set_i       (push_set),
      .push_way_i       (push_way),
      .push_word_i      (push_word),
      .path_full_o      (path_full),
      .path_last_bank_o (path_last_bank),
      .free_load_i      (free_load),
      .free_bank_i      (free_bank_next),
      .free_set_i       (free_set_next),
      .free_way_i       (free_way_next),
      .move_load_i      (move_load),
      .move_step_i      (move_step),
      .move_last_o      (move_last),
      .target_bank_o    (move_bank),
      .target_set_o     (move_set),
      .target_way_o     (move_way),
      .source_word_o    (move_word)
  );

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  logic                     write_load;
  logic [     TableIdx-1:0] write_table_next;
  logic [WriteRowWidth-1:0] write_row_next;
  logic [   WriteWidth-1:0] write_data_next;
  logic                     write_last_next;
  logic [     TableIdx-1:0] write_table_q;
  logic [WriteRowWidth-1:0] write_row_q;
  logic [   WriteWidth-1:0] write_data_q;
  logic                     write_last_q;
  logic                     write_granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_table_q <= '0;
      write_row_q   <= '0;
      write_data_q  <= '0;
      write_last_q  <= 1'b0;
    end else if (write_load) begin
      write_table_q <= write_table_next;
      write_row_q   <= write_row_next;
      write_data_q  <= write_data_next;
      write_last_q  <= write_last_next;
    end
  end

  assign write_granted = (state_q == EngWrite) && ((write_table_q == TernaryTable) ?
      ternary_gnt_i : host_gnt_i[write_table_q[TableIdx-2:0]]);

  // Request ports
  always_comb begin
    for (int table_idx = 0; table_idx < HostTables; table_idx++) begin
      host_req_o[table_idx] = '0;
      host_req_o[table_idx].valid = (host_reading && read_pend[table_idx]) ||
          ((state_q == EngWrite) && (write_table_q == TableIdx'(table_idx)));
      host_req_o[table_idx].we = state_q == EngWrite;
      if (state_q == EngWrite) begin
        host_req_o[table_idx].addr = MntAddrWidth'(write_row_q);
      end else if (state_q == EngWalkRead) begin
        host_req_o[table_idx].addr = MntAddrWidth'(walk_set_q);
      end else begin
        host_req_o[table_idx].addr = MntAddrWidth'(set_q[table_idx/Ways]);
      end
      host_req_o[table_idx].wdata = MntDataWidth'(write_data_q);
      if (state_q == EngProbe) begin
        host_req_o[table_idx] = probe_req[table_idx];
      end
    end
    ternary_req_o = '0;
    ternary_req_o.valid = scan_req || ((state_q == EngWrite) && (write_table_q == TernaryTable));
    ternary_req_o.we = state_q == EngWrite;
    ternary_req_o.addr  = (state_q == EngWrite) ? MntAddrWidth'(write_row_q) :
        MntAddrWidth'(scan_addr);
    ternary_req_o.wdata = MntDataWidth'(write_data_q);
  end

  // Drain mark of the latest write
  logic                       mark_valid_q;
  logic [DrainCountWidth-1:0] mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= 1'b0;
      mark_q       <= '0;
    end else if (cmd_accept) begin
      mark_valid_q <= 1'b0;
    end else if (write_granted) begin
      mark_valid_q <= 1'b1;
      mark_q       <= admit_count_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  gbl_status_e                       status_q;
  gbl_status_e                       status_next;
  logic                              status_load;
  gbl_perr_t                         perr_next;

  logic                              to_ternary;
  // A victim's parity and forwarding index travel with its word
  /* verilator lint_off UNUSEDSIGNAL */
  gbl_host_way_t                     victim_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [HostWordWidth-1:0] victim_word;

  // The first victim comes from the route's own sets, later ones from the set just read
  assign victim_word = (state_q == EngProbe) ? way_word[{walk_start_bank, walk_start_way}] :
      way_word[{walk_bank_q, walk_victim_way}];
  assign victim_entry = gbl_host_way_t'(victim_word[HostEntryWidth-1:0]);

  always_comb begin
    state_next       = state_q;
    status_load      = 1'b0;
    status_next      = StOk;
    perr_next        = '0;
    hash_load        = 1'b0;
    hash_vrf_next    = vrf_q;
    hash_addr_next   = addr_q;
    read_start       = '0;
    scan_start       = 1'b0;
    write_load       = 1'b0;
    write_table_next = '0;
    write_row_next   = '0;
    write_data_next  = '0;
    write_last_next  = 1'b1;
    probe_start      = 1'b0;
    path_push        = 1'b0;
    push_bank        = 1'b0;
    push_set         = '0;
    push_way         = '0;
    push_word        = '0;
    path_clear       = 1'b0;
    free_load        = 1'b0;
    free_bank_next   = walk_bank_q;
    free_set_next    = walk_set_q;
    free_way_next    = walk_free_way;
    walk_load        = 1'b0;
    walk_bank_next   = 1'b0;
    move_load        = 1'b0;
    move_step        = 1'b0;
    to_ternary       = 1'b0;

    unique case (state_q)
      EngIdle: begin
        if (cmd_accept) begin
          hash_load      = 1'b1;
          hash_vrf_next  = cmd_vrf;
          hash_addr_next = cmd_addr;
          state_next     = EngHash;
        end
      end

      EngHash: begin
        if (range_bad_q) begin
          status_load = 1'b1;
          status_next = StRange;
          state_next  = EngDone;
        end else begin
          read_start = is_host ? '1 : '0;
          scan_start = 1'b1;
          path_clear = 1'b1;
          state_next = EngRead;
        end
      end

      EngRead: begin
        if (!read_busy && scan_done) begin
          state_next = EngDecide;
        end
      end

      EngDecide: begin
        if (!is_prune && ((is_host && host_bad) || scan_bad)) begin
          status_load = 1'b1;
          status_next = StParity;
          perr_next.valid = 1'b1;
          if (is_host && host_bad) begin
            perr_next.table_id = TblHost0 + TableIdWidth'(host_bad_table);
            perr_next.addr     = MntAddrWidth'(set_q[host_bad_table[WayWidth]]);
          end else begin
            perr_next.table_id = TblTernary;
            perr_next.addr     = MntAddrWidth'(scan_bad_idx);
          end
          state_next = EngDone;
        end else if (is_add) begin
          if ((is_host && host_found) || scan_found) begin
            status_load = 1'b1;
            status_next = StExists;
            state_next  = EngDone;
          end else if (!is_host) begin
            to_ternary = 1'b1;
          end else if (bank_free[0] && (bank_count[0] <= bank_count[1])) begin
            write_load       = 1'b1;
            write_table_next = TableIdx'({1'b0, bank_free_way[0]});
            write_row_next   = WriteRowWidth'(set_q[0]);
            write_data_next  = WriteWidth'(host_word);
            state_next       = EngWrite;
          end else if (bank_free[1]) begin
            write_load       = 1'b1;
            write_table_next = TableIdx'({1'b1, bank_free_way[1]});
            write_row_next   = WriteRowWidth'(set_q[1]);
            write_data_next  = WriteWidth'(host_word);
            state_next       = EngWrite;
          end else begin
            probe_start = 1'b1;
            state_next  = EngProbe;
          end
        end else if (is_host && host_found) begin
          write_load       = 1'b1;
          write_table_next = host_found_table;
          write_row_next   = WriteRowWidth'(set_q[host_found_table[WayWidth]]);
          write_data_next  = is_modify ? WriteWidth'(host_word) : '0;
          state_next       = EngWrite;
        end else if (scan_found) begin
          write_load       = 1'b1;
          write_table_next = TernaryTable;
          write_row_next   = WriteRowWidth'(scan_found_idx);
          write_data_next  = is_modify ? WriteWidth'(ternary_word) : '0;
          state_next       = EngWrite;
        end else begin
          status_load = 1'b1;
          status_next = StNotFound;
          state_next  = EngDone;
        end
      end

      // Both sets full: one move if a resident has room in its other set,
      // else a walk from a victim in either set
      EngProbe: begin
        if (probe_done && probe_found) begin
          path_push      = 1'b1;
          push_bank      = probe_resident[WayWidth];
          push_set       = set_q[probe_resident[WayWidth]];
          push_way       = probe_resident[WayWidth-1:0];
          push_word      = way_word[probe_resident];
          free_load      = 1'b1;
          free_bank_next = !probe_resident[WayWidth];
          free_set_next  = probe_set;
          free_way_next  = probe_way;
          move_load      = 1'b1;
          state_next     = EngMoveLoad;
        end else if (probe_done) begin
          path_push      = 1'b1;
          push_bank      = walk_start_bank;
          push_set       = set_q[walk_start_bank];
          push_way       = walk_start_way;
          push_word      = victim_word;
          hash_load      = 1'b1;
          hash_vrf_next  = victim_entry.vrf;
          hash_addr_next = victim_entry.addr;
          state_next     = EngWalkHash;
        end
      end

      // The resident last put on the path moves to its set in the other bank
      EngWalkHash: begin
        walk_load = 1'b1;
        walk_bank_next = !path_last_bank;
        read_start = walk_bank_next ? {{Ways{1'b1}}, {Ways{1'b0}}} : {{Ways{1'b0}}, {Ways{1'b1}}};
        state_next = EngWalkRead;
      end

      EngWalkRead: begin
        if (!read_busy) begin
          state_next = EngWalkPick;
        end
      end

      EngWalkPick: begin
        if (walk_bad_any) begin
          status_load = 1'b1;
          status_next = StParity;
          perr_next   = walk_perr;
          state_next  = EngDone;
        end else if (walk_free) begin
          free_load  = 1'b1;
          move_load  = 1'b1;
          state_next = EngMoveLoad;
        end else if (path_full || !walk_victim_ok) begin
          to_ternary = 1'b1;
        end else begin
          path_push      = 1'b1;
          push_bank      = walk_bank_q;
          push_set       = walk_set_q;
          push_way       = walk_victim_way;
          push_word      = victim_word;
          hash_load      = 1'b1;
          hash_vrf_next  = victim_entry.vrf;
          hash_addr_next = victim_entry.addr;
          state_next     = EngWalkHash;
        end
      end

      // Step k writes resident k-1 over resident k, the last one into the
      // free way and the new route over the first resident
      EngMoveLoad: begin
        write_load       = 1'b1;
        write_table_next = TableIdx'({move_bank, move_way});
        write_row_next   = WriteRowWidth'(move_set);
        if (move_last) begin
          write_data_next = WriteWidth'(host_word);
          write_last_next = 1'b1;
        end else begin
          write_data_next = WriteWidth'(move_word);
          write_last_next = 1'b0;
        end
        state_next = EngWrite;
      end

      EngWrite: begin
        if (write_granted) begin
          if (write_last_q) begin
            status_load = 1'b1;
            status_next = StOk;
            state_next  = EngDone;
          end else begin
            move_step  = 1'b1;
            state_next = EngMoveLoad;
          end
        end
      end

      EngDone: begin
        if (cpl_ready_i) begin
          state_next = EngIdle;
        end
      end

      default: state_next = EngIdle;
    endcase

    // A /65 to /127 add, or a /128 that found no host way, takes the lowest
    // free ternary entry
    if (to_ternary) begin
      if (scan_free) begin
        write_load       = 1'b1;
        write_table_next = TernaryTable;
        write_row_next   = WriteRowWidth'(scan_free_idx);
        write_data_next  = WriteWidth'(ternary_word);
        state_next       = EngWrite;
      end else begin
        status_load = 1'b1;
        status_next = StNoSpace;
        state_next  = EngDone;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EngIdle;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= StOk;
    end else if (status_load) begin
      status_q <= status_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
    end else if (state_q == EngHash) begin
      set_q <= hash_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_o <= '0;
    end else begin
      perr_o <= perr_next;
    end
  end

  assign cpl_valid_o      = state_q == EngDone;
  assign cpl_o.status     = status_q;
  assign cpl_o.info       = '0;
  assign cpl_o.mark_valid = mark_valid_q;
  assign cpl_o.mark       = mark_q;

endmodule
