// Cuckoo path of the long-prefix engine
//
// We keep the residents that a walk has put on its path, pick the next victim
// from the set just read, and hand the path back step by step when the engine
// writes it, last resident first. A way already on the path is never picked
// again, so the path has no loop.
module gbl_long_prefix_walk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned MaxMoves = 8,
    localparam int unsigned SetWidth = (HostSets > 1) ? $clog2(HostSets) : 1,
    localparam int unsigned Ways = HostTables / 2,
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned HostWordWidth = $bits(gbl_host_way_t) + 1,
    localparam int unsigned PathIdxWidth = $clog2(MaxMoves + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic      [   HostTables-1:0] way_valid_i,
    input  logic      [   HostTables-1:0] way_bad_i,
    output logic                          start_bank_o,
    output logic      [     WayWidth-1:0] start_way_o,
    input  logic                          walk_load_i,
    input  logic                          walk_bank_i,
    input  logic      [     SetWidth-1:0] walk_set_i,
    output logic                          walk_bank_o,
    output logic      [     SetWidth-1:0] walk_set_o,
    output logic                          walk_free_o,
    output logic      [     WayWidth-1:0] walk_free_way_o,
    output logic                          walk_bad_any_o,
    output gbl_perr_t                     walk_perr_o,
    output logic                          walk_victim_ok_o,
    output logic      [     WayWidth-1:0] walk_victim_way_o,
    input  logic                          path_clear_i,
    input  logic                          path_push_i,
    input  logic                          push_bank_i,
    input  logic      [     SetWidth-1:0] push_set_i,
    input  logic      [     WayWidth-1:0] push_way_i,
    input  logic      [HostWordWidth-1:0] push_word_i,
    output logic                          path_full_o,
    output logic                          path_last_bank_o,
    input  logic                          free_load_i,
    input  logic                          free_bank_i,
    input  logic      [     SetWidth-1:0] free_set_i,
    input  logic      [     WayWidth-1:0] free_way_i,
    input  logic                          move_load_i,
    input  logic                          move_step_i,
    output logic                          move_last_o,
    output logic                          target_bank_o,
    output logic      [     SetWidth-1:0] target_set_o,
    output logic      [     WayWidth-1:0] target_way_o,
    output logic      [HostWordWidth-1:0] source_word_o
);

  localparam int unsigned StepIdxWidth = $clog2(MaxMoves);
  localparam int unsigned LfsrWidth = 16;
  localparam logic [LfsrWidth-1:0] LfsrSeed = 16'hACE1;

  // Victim choice
  logic [LfsrWidth-1:0] lfsr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrSeed;
    end else begin
      lfsr_q <= {lfsr_q[LfsrWidth-2:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  assign start_bank_o = lfsr_q[0];
  assign start_way_o  = lfsr_q[WayWidth:1];

  typedef struct packed {
    logic                     bank;
    logic [SetWidth-1:0]      set;
    logic [WayWidth-1:0]      way;
    logic [HostWordWidth-1:0] word;
  } path_step_t;

  // Path
  path_step_t [    MaxMoves-1:0] path_q;
  logic       [PathIdxWidth-1:0] path_len_q;
  logic       [PathIdxWidth-1:0] path_len_next;
  path_step_t                    push_step;

  assign push_step.bank = push_bank_i;
  assign push_step.set  = push_set_i;
  assign push_step.way  = push_way_i;
  assign push_step.word = push_word_i;

  always_comb begin
    path_len_next = path_len_q;
    if (path_clear_i) begin
      path_len_next = '0;
    end else if (path_push_i) begin
      path_len_next = path_len_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q     <= '0;
      path_len_q <= '0;
    end else begin
      if (path_push_i && !path_clear_i) begin
        path_q[StepIdxWidth'(path_len_q)] <= push_step;
      end
      path_len_q <= path_len_next;
    end
  end

  assign path_full_o      = 32'(path_len_q) == MaxMoves;
  assign path_last_bank_o = path_q[StepIdxWidth'(path_len_q-1'b1)].bank;

  // Set being read
  logic                walk_bank_q;
  logic [SetWidth-1:0] walk_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_bank_q <= 1'b0;
      walk_set_q  <= '0;
    end else if (walk_load_i) begin
      walk_bank_q <= walk_bank_i;
      walk_set_q  <= walk_set_i;
    end
  end

  assign walk_bank_o = walk_bank_q;
  assign walk_set_o  = walk_set_q;

  // Victim pick over the set just read
  logic [    Ways-1:0] walk_valid;
  logic [    Ways-1:0] walk_bad;
  logic [    Ways-1:0] walk_excluded;
  logic                walk_free;
  logic [WayWidth-1:0] walk_free_way;
  logic                walk_bad_any;
  logic [WayWidth-1:0] walk_bad_way;
  logic                walk_victim_ok;
  logic [WayWidth-1:0] walk_victim_way;

  for (genvar way = 0; way < Ways; way++) begin : g_walk_way
    assign walk_valid[way] = way_valid_i[{walk_bank_q, WayWidth'(way)}];
    assign walk_bad[way]   = way_bad_i[{walk_bank_q, WayWidth'(way)}];
  end

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      walk_excluded[way] = 1'b0;
      for (int step = 0; step < MaxMoves; step++) begin
        if ((PathIdxWidth'(step) < path_len_q) && (path_q[step].bank == walk_bank_q) &&
            (path_q[step].set == walk_set_q) && (path_q[step].way == WayWidth'(way))) begin
          walk_excluded[way] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    walk_free       = 1'b0;
    walk_free_way   = '0;
    walk_bad_any    = 1'b0;
    walk_bad_way    = '0;
    walk_victim_ok  = 1'b0;
    walk_victim_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!walk_valid[way]) begin
        walk_free     = 1'b1;
        walk_free_way = WayWidth'(way);
      end
      if (walk_bad[way]) begin
        walk_bad_any = 1'b1;
        walk_bad_way = WayWidth'(way);
      end
    end
    for (int offset = Ways - 1; offset >= 0; offset--) begin
      if (!walk_excluded[start_way_o+WayWidth'(offset)]) begin
        walk_victim_ok  = 1'b1;
        walk_victim_way = start_way_o + WayWidth'(offset);
      end
    end
  end

  assign walk_free_o       = walk_free;
  assign walk_free_way_o   = walk_free_way;
  assign walk_bad_any_o    = walk_bad_any;
  assign walk_victim_ok_o  = walk_victim_ok;
  assign walk_victim_way_o = walk_victim_way;

  // Parity report of the set just read
  always_comb begin
    walk_perr_o = '0;
    if (walk_bad_any) begin
      walk_perr_o.valid    = 1'b1;
      walk_perr_o.table_id = TblHost0 + TableIdWidth'({walk_bank_q, walk_bad_way});
      walk_perr_o.addr     = MntAddrWidth'(walk_set_q);
    end
  end

  // Free way at the end of the path
  logic                free_bank_q;
  logic [SetWidth-1:0] free_set_q;
  logic [WayWidth-1:0] free_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_bank_q <= 1'b0;
      free_set_q  <= '0;
      free_way_q  <= '0;
    end else if (free_load_i) begin
      free_bank_q <= free_bank_i;
      free_set_q  <= free_set_i;
      free_way_q  <= free_way_i;
    end
  end

  // Moves: step k writes resident k-1 over resident k, the last resident into
  // the free way and the new route over the first resident
  logic       [PathIdxWidth-1:0] move_idx_q;
  // Only the place of the target and the word of the source are used
  /* verilator lint_off UNUSEDSIGNAL */
  path_step_t                    move_target;
  path_step_t                    move_source;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          move_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_idx_q <= '0;
    end else if (move_load_i) begin
      move_idx_q <= path_len_next;
    end else if (move_step_i) begin
      move_idx_q <= move_idx_q - 1'b1;
    end
  end

  assign move_target = path_q[StepIdxWidth'(move_idx_q)];
  assign move_source = path_q[StepIdxWidth'(move_idx_q-1'b1)];
  assign move_first  = move_idx_q == path_len_q;
  assign move_last_o = move_idx_q == '0;

  always_comb begin
    if (move_first) begin
      target_bank_o = free_bank_q;
      target_set_o  = free_set_q;
      target_way_o  = free_way_q;
    end else begin
      target_bank_o = move_target.bank;
      target_set_o  = move_target.set;
      target_way_o  = move_target.way;
    end
  end

  assign source_word_o = move_source.word;

endmodule
