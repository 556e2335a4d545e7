// Top-level tests of route updates whose child arrays lie across node bank lines, included in tb_top

// IPv4 levels 1 to 5 start at /2, /8, /14, /20 and /26. A parent here is the
// level-3 node of a /14, and its children are the level-4 nodes of its 64
// /20s. Child c of a parent holds one /24 of the /20 at chunk c, and a
// grandchild is a /28 in the same /20, which gives that child a level-5
// child. The /24s of neighbouring chunks differ in the /24 bits inside their
// /20, so a lookup that read a neighbour's row in place of its own would
// match another prefix and another next hop.
localparam int unsigned LnLineRows = 8;
localparam int unsigned LnLineHalves = 2 * LnLineRows;
localparam int unsigned LnChildren = 1 << Stride;
localparam int unsigned LnParentLen = 14;
localparam int unsigned LnParentLevel = 3;
localparam int unsigned LnStreamDepth = 16;
localparam int unsigned LnNeighbourSpan = 8;
localparam int unsigned LnSpanningLeast = 100;

// The sizes test has one parent in VRF 6 and two spacer parents beside it.
// The spacers' children keep the /8's array of full nodes, so the parent's
// own row never moves. The allocator cuts every block from an aligned piece
// of a power of two, so only arrays of up to four leaves or two full nodes
// can start on any row of a line. Rounds of such small arrays resize the
// spacers' leaf arrays each time, which moves the free pieces that the
// parent's next array is cut from. The rounds of each form go on until that
// form's arrays have started on every row of a line, within a limit.
localparam int unsigned LsVrf = 6;
localparam bit [31:0] LsParent = 32'h1400_0000;
localparam int unsigned LsSpacers = 2;
localparam bit [31:0] LsSpacer[LsSpacers] = '{32'h1404_0000, 32'h1408_0000};
localparam int unsigned LsSpacerMax = 7;
localparam int unsigned LsSmallLeaves = 4;
localparam int unsigned LsSmallRoundsLeast = 32;
localparam int unsigned LsSmallRoundsMost = 512;

// The neighbours test has three parents under each of two /8s in eight VRFs
localparam int unsigned LbVrfFirst = 16;
localparam int unsigned LbVrfs = 8;
localparam int unsigned LbSlash8s = 2;
localparam int unsigned LbParentsPerSlash8 = 3;
localparam int unsigned LbChildrenMax = 3;
localparam int unsigned LbBatch = 8;
localparam int unsigned LbOpsDefault = 480;
localparam int unsigned LbSharedLinesLeast = 8;

typedef logic [LnChildren-1:0] ln_bitmap_t;

// A child position and the prefix a command changes there
typedef struct {
  int unsigned vrf;
  bit [31:0]   parent;
  int unsigned chunk;
  int unsigned len;
  bit [127:0]  addr;
} ln_site_t;

typedef struct {
  logic [7:0] opcode;
  ms_route_t  route;
  ln_site_t   site;
} ln_step_t;

// Stream state
ln_site_t ln_focus_q[$];
longint ln_focus_base;
ln_site_t ln_spread_q[$];
bit ln_spread_live;
bit ln_stream_on;
longint ln_keys_sent;

// Child arrays seen after a command: start and end row of a line, by form
// (0 leaves, 1 full nodes), and start and end half row of a line for leaves
longint ln_placed[2];
logic [LnLineRows-1:0] ln_start_row[2];
logic [LnLineRows-1:0] ln_end_row[2];
logic [LnLineHalves-1:0] ln_start_half;
logic [LnLineHalves-1:0] ln_end_half;

// Units before the updates
longint ln_baseline[PoolCount];

initial begin
  ln_stream_on   = 1'b0;
  ln_spread_live = 1'b0;
  ln_keys_sent   = 0;
  ln_focus_base  = 0;
end

// ---------------------------------------------------------------------------
// Prefixes
// ---------------------------------------------------------------------------

function automatic bit [31:0] ln_slash20(bit [31:0] parent, int unsigned chunk);
  return parent | (32'(chunk) << 12);
endfunction

// The /24 bits inside the /20 step by five from one chunk to the next
function automatic bit [31:0] ln_child_addr(bit [31:0] parent, int unsigned chunk);
  return parent | (32'(chunk) << 12) | (32'((chunk * 5) % 16) << 8);
endfunction

function automatic bit [31:0] ln_grandchild_addr(bit [31:0] parent, int unsigned chunk);
  return parent | (32'(chunk) << 12) | (32'((chunk * 5 + 8) % 16) << 8) | 32'h70;
endfunction

function automatic ln_site_t ln_site(int unsigned vrf, bit [31:0] parent, int unsigned chunk,
                                     int unsigned len, bit [31:0] addr);
  ln_site_t site;
  site.vrf = vrf;
  site.parent = parent;
  site.chunk = chunk;
  site.len = len;
  site.addr = 128'(addr);
  return site;
endfunction

function automatic ln_step_t ln_child_step(logic [7:0] opcode, int unsigned vrf, bit [31:0] parent,
                                           int unsigned chunk, gbl_fwd_t fwd);
  ln_step_t step;
  step.opcode = opcode;
  step.site   = ln_site(vrf, parent, chunk, 24, ln_child_addr(parent, chunk));
  step.route  = ch_route(vrf, FamilyV4, 24, step.site.addr, fwd);
  return step;
endfunction

function automatic ln_step_t ln_grandchild_step(
    logic [7:0] opcode, int unsigned vrf, bit [31:0] parent, int unsigned chunk, gbl_fwd_t fwd);
  ln_step_t step;
  step.opcode = opcode;
  step.site   = ln_site(vrf, parent, chunk, 28, ln_grandchild_addr(parent, chunk));
  step.route  = ch_route(vrf, FamilyV4, 28, step.site.addr, fwd);
  return step;
endfunction

// A /14 parent, aimed at by keys as the site of chunk 0
function automatic ln_step_t ln_parent_step(int unsigned vrf, bit [31:0] parent, gbl_fwd_t fwd);
  ln_step_t step;
  step.opcode = OpRouteAdd;
  step.site   = ln_site(vrf, parent, 0, LnParentLen, parent);
  step.route  = ch_route(vrf, FamilyV4, LnParentLen, step.site.addr, fwd);
  return step;
endfunction

function automatic gbl_fwd_t ln_child_fwd(int unsigned chunk);
  return lk_fwd(FwdNexthop, 1 + chunk % 64);
endfunction

// ---------------------------------------------------------------------------
// Key stream
// ---------------------------------------------------------------------------

// Inside the site's prefix, or anywhere in its /20, which falls to the /14
// where no /24 or /28 matches
function automatic bit [127:0] ln_site_dst(ln_site_t site);
  if ($urandom_range(3) == 0)
    return lk_inside(FamilyV4, 20, 128'(ln_slash20(site.parent, site.chunk)));
  return lk_inside(FamilyV4, site.len, site.addr);
endfunction

// A child up to eight chunks away, in the same line or the next
function automatic ln_site_t ln_neighbour(ln_site_t site);
  ln_site_t    other;
  int          chunk;
  int unsigned step;
  step  = $urandom_range(LnNeighbourSpan, 1);
  chunk = $urandom_range(1) ? int'(site.chunk) + int'(step) : int'(site.chunk) - int'(step);
  if (chunk < 0 || chunk >= int'(LnChildren))
    chunk = (chunk < 0) ? int'(site.chunk) + int'(step) : int'(site.chunk) - int'(step);
  other = ln_site(site.vrf, site.parent, chunk, 24, ln_child_addr(site.parent, chunk));
  if ($urandom_range(3) == 0) begin
    other.len  = 28;
    other.addr = 128'(ln_grandchild_addr(site.parent, chunk));
  end
  return other;
endfunction

// Two fifths on the command in flight or the next one, three tenths on a
// neighbour of it, the rest spread over every site of the test, or over the
// routes the model holds, whose arrays lie beside the changed one
function automatic gbl_key_t ln_pick_key();
  ln_site_t    site;
  rt_prefix_t  live;
  int          first;
  int          pick;
  int unsigned choice;
  choice = $urandom_range(99);
  if (ln_focus_q.size() != 0 && choice < 70) begin
    first = int'(lk_cmd_done - ln_focus_base);
    if (first < 0) first = 0;
    pick = first + int'($urandom_range(1));
    if (pick >= ln_focus_q.size()) pick = ln_focus_q.size() - 1;
    site = ln_focus_q[pick];
    if (choice >= 40) site = ln_neighbour(site);
  end else if (ln_spread_live && rt_live.size() != 0) begin
    live = rt_live[$urandom_range(rt_live.size()-1)];
    return rt_key(live.vrf, FamilyV4, lk_inside(FamilyV4, live.len, live.addr));
  end else if (ln_spread_q.size() != 0) begin
    site = ln_spread_q[$urandom_range(ln_spread_q.size()-1)];
  end else begin
    return rt_key(LsVrf, FamilyV4, lk_random_addr(FamilyV4));
  end
  return rt_key(site.vrf, FamilyV4, ln_site_dst(site));
endfunction

initial begin : ln_streamer
  seed_process(310);
  forever begin
    wait (ln_stream_on);
    while (ln_stream_on) begin
      while (key_q.size() < int'(LnStreamDepth) && ln_stream_on) begin
        void'(vsb_send(ln_pick_key(), "lines stream"));
        ln_keys_sent++;
      end
      @(posedge clk_i);
    end
  end
end

task automatic ln_stream_start();
  vsb_settle();
  vsb_clear_counts();
  ln_keys_sent = 0;
  ln_stream_on = 1'b1;
  repeat (200) @(posedge clk_i);
endtask

task automatic ln_stream_stop();
  ln_stream_on = 1'b0;
  @(posedge clk_i);
  lk_wait(200000);
  vsb_drain();
endtask

// ---------------------------------------------------------------------------
// Commands and checks
// ---------------------------------------------------------------------------

// Commands back to back, every one expected to complete ok
task automatic ln_run(input string what, input ln_step_t steps[$]);
  ms_route_t route;
  lk_check(lk_cmd_q.size() == 0, $sformatf("%s: %0d commands already queued", what, lk_cmd_q.size()
           ));
  ln_focus_q.delete();
  ln_focus_base = lk_cmd_done;
  foreach (steps[i]) begin
    route = steps[i].route;
    ln_focus_q.push_back(steps[i].site);
    lk_check(rt_op(steps[i].opcode, route.vrf, route.family, route.len, route.addr, route.fwd
             ) == StOk, $sformatf("%s: step %0d is not a command that can complete ok", what, i));
  end
  lk_cmd_statuses.delete();
  rt_run(what);
  lk_check(lk_cmd_statuses.size() == steps.size(), $sformatf(
           "%s: %0d completions for %0d commands", what, lk_cmd_statuses.size(), steps.size()));
  foreach (lk_cmd_statuses[i])
    lk_check(lk_cmd_statuses[i] == StOk, $sformatf(
             "%s: command %0d (opcode %02h, /%0d at %08h) completed with status %02h",
             what,
             i,
             steps[i].opcode,
             steps[i].route.len,
             steps[i].route.addr[31:0],
             lk_cmd_statuses[i]
             ));
endtask

// Where a child array lies in its lines
function automatic void ln_place(bit leaves, int unsigned base, int unsigned count);
  int unsigned first_row;
  int unsigned last_row;
  int unsigned form;
  form = leaves ? 0 : 1;
  if (leaves) begin
    first_row = base / 2;
    last_row = (base + count - 1) / 2;
    ln_start_half[base%LnLineHalves] = 1'b1;
    ln_end_half[(base+count-1)%LnLineHalves] = 1'b1;
  end else begin
    first_row = base / 2;
    last_row  = base / 2 + count - 1;
  end
  ln_placed[form]++;
  ln_start_row[form][first_row%LnLineRows] = 1'b1;
  ln_end_row[form][last_row%LnLineRows] = 1'b1;
endfunction

// The parent's word against the children the model gives it, by the
// specification's layout, and where its array lies
task automatic ln_probe(input string what, input rt_loc_t loc, input ln_bitmap_t expected,
                        input bit leaves);
  word_t     word;
  gbl_node_t node;
  rt_raw_read(loc.table_id, loc.row, word);
  node = gbl_node_t'(word[NodeWidth-1:0]);
  lk_check(^word[RowWidth-1:0] == 1'b0, $sformatf(
           "%s: the parent's row %0d of table %0d has bad parity", what, loc.row, loc.table_id));
  lk_check(
      node.child_bitmap == expected, $sformatf(
      "%s: the parent's child bitmap is %016h, expected %016h", what, node.child_bitmap, expected));
  if (expected == '0) return;
  lk_check(node.child_leaf == leaves, $sformatf(
           "%s: the parent's %0d children are %s, expected %s",
           what,
           $countones(
               expected
           ),
           node.child_leaf ? "leaves" : "full nodes",
           leaves ? "leaves" : "full nodes"
           ));
  lk_check(node.child_leaf || node.child_base[0] == 1'b0, $sformatf(
           "%s: an array of full nodes starts at half row %0d", what, node.child_base));
  if (node.child_bitmap == expected && node.child_leaf == leaves)
    ln_place(leaves, int'(node.child_base), $countones(expected));
endtask

// Units reachable from the IPv4 root rows of the given VRFs against the
// pool registers; no other root row holds a route in these tests
task automatic ln_units(input string what, input int unsigned vrfs[$]);
  ch_word_t root;
  ch_reach_start.delete();
  foreach (vrfs[i]) begin
    root.level = 0;
    root.family = FamilyV4;
    root.leaf = 1'b0;
    root.row = tb_root_row(FamilyV4, vrfs[i]);
    root.half = 0;
    ch_reach_start.push_back(root);
  end
  ch_reach(what);
  ch_reach_start.delete();
  lk_check(ch_reach_bad == 0, $sformatf(
           "%s: %0d reachable words with bad parity", what, ch_reach_bad));
  lk_check(ch_reach_overlap == 0, $sformatf(
           "%s: %0d units held by two blocks", what, ch_reach_overlap));
  ch_serve(ChServePools);
endtask

// A key inside every trie route of the model in these VRFs, after the
// stream has stopped, each checked against the final state
task automatic ln_sweep(input string what, input int unsigned vrfs[$]);
  gbl_ref_route_t routes[$];
  longint         sent;
  sent = 0;
  foreach (vrfs[v]) begin
    lk_model.trie_routes(VrfWidth'(vrfs[v]), FamilyV4, routes);
    foreach (routes[i]) begin
      void'(vsb_send(
          rt_key(vrfs[v], FamilyV4, lk_inside(FamilyV4, routes[i].len, routes[i].addr)), what
      ));
      sent++;
      while (key_q.size() > 32) @(posedge clk_i);
    end
  end
  lk_wait(200000);
  vsb_drain();
  tb_info($sformatf("%s: %0d routes looked up", what, sent));
endtask

// Load, key and version checks of a run
task automatic ln_stream_checks(input string test);
  ln_stream_stop();
  lk_check(ln_keys_sent > 0 && vsb_checked == ln_keys_sent, $sformatf(
           "%s: %0d keys sent and %0d results checked", test, ln_keys_sent, vsb_checked));
  lk_check(keys_accepted == results_done, $sformatf(
           "%s: %0d keys accepted and %0d results", test, keys_accepted, results_done));
  lk_check(vsb_mismatches == 0, $sformatf("%s: %0d mismatches", test, vsb_mismatches));
  vsb_report(test);
  rt_require_spanning(LnSpanningLeast, test);
endtask

function automatic void ln_clear_places();
  for (int form = 0; form < 2; form++) begin
    ln_placed[form] = 0;
    ln_start_row[form] = '0;
    ln_end_row[form] = '0;
  end
  ln_start_half = '0;
  ln_end_half   = '0;
endfunction

// Offsets seen from 0 up, x where seen
function automatic string ln_offsets(logic [LnLineHalves-1:0] seen, int unsigned count);
  string text;
  text = "";
  for (int i = 0; i < int'(count); i++) text = {text, seen[i] ? "x" : "."};
  return text;
endfunction

// ---------------------------------------------------------------------------
// Child arrays of every size under one parent
// ---------------------------------------------------------------------------

// Present children from lowest to highest chunk
function automatic void ln_present(ln_bitmap_t present, ref int unsigned chunks[$]);
  chunks = {};
  for (int unsigned c = 0; c < LnChildren; c++) if (present[c]) chunks.push_back(c);
endfunction

// The first, middle and last present child, each once
function automatic void ln_targets(ln_bitmap_t present, ref int unsigned targets[$]);
  int unsigned chunks[$];
  ln_present(present, chunks);
  targets = {};
  if (chunks.size() == 0) return;
  targets.push_back(chunks[0]);
  if (chunks.size() > 2) targets.push_back(chunks[chunks.size()/2]);
  if (chunks.size() > 1) targets.push_back(chunks[chunks.size()-1]);
endfunction

// Each spacer to a new size of one to seven leaves
function automatic void ln_spacer_steps(ref ln_bitmap_t spacers[LsSpacers], ref ln_step_t steps[$]);
  int unsigned size;
  int unsigned count;
  int unsigned chunks[$];
  int unsigned pick;
  for (int s = 0; s < int'(LsSpacers); s++) begin
    size  = $urandom_range(LsSpacerMax, 1);
    count = $countones(spacers[s]);
    while (count != size) begin
      chunks = {};
      for (int unsigned c = 0; c < LnChildren; c++) begin
        if (spacers[s][c] == (count > size)) chunks.push_back(c);
      end
      pick = chunks[$urandom_range(chunks.size()-1)];
      if (spacers[s][pick])
        steps.push_back(ln_child_step(OpRouteDelete, LsVrf, LsSpacer[s], pick, '0));
      else steps.push_back(ln_child_step(OpRouteAdd, LsVrf, LsSpacer[s], pick, rt_random_fwd()));
      spacers[s][pick] = !spacers[s][pick];
      count = $countones(spacers[s]);
    end
  end
endfunction

// The spacers back to their first child alone
function automatic void ln_spacer_reset(ref ln_bitmap_t spacers[LsSpacers], ref ln_step_t steps[$]);
  for (int s = 0; s < int'(LsSpacers); s++) begin
    if (!spacers[s][0])
      steps.push_back(ln_child_step(OpRouteAdd, LsVrf, LsSpacer[s], 0, ln_child_fwd(0)));
    for (int unsigned c = 1; c < LnChildren; c++) begin
      if (spacers[s][c]) steps.push_back(ln_child_step(OpRouteDelete, LsVrf, LsSpacer[s], c, '0));
    end
    spacers[s] = ln_bitmap_t'(1);
  end
endfunction

// A child added at a free chunk other than the anchor's, or one deleted
function automatic ln_step_t ln_small_step(ref ln_bitmap_t present, input bit add,
                                           input int anchor);
  int unsigned chunks[$];
  int unsigned pick;
  chunks = {};
  for (int unsigned c = 0; c < LnChildren; c++) begin
    if (present[c] != add && int'(c) != anchor) chunks.push_back(c);
  end
  pick = chunks[$urandom_range(chunks.size()-1)];
  present[pick] = add;
  if (add) return ln_child_step(OpRouteAdd, LsVrf, LsParent, pick, rt_random_fwd());
  return ln_child_step(OpRouteDelete, LsVrf, LsParent, pick, '0);
endfunction

// The parent grows from one leaf to 64, and at every size its first, middle
// and last child is deleted and added back, each pair back to back. One
// child then gains a grandchild, which copies the 64 leaves as full nodes,
// and the parent shrinks back to that child, with the same pairs at every
// size. A pair on the child with the grandchild deletes and adds the
// grandchild instead, which copies the array as leaves and back. Rounds of
// small arrays beside resized spacers run before the leaves grow and again
// once one full node is left. The parent's word is read after every grow,
// shrink, pair and round. +LN_PAIRS_EVERY=k runs the pairs only at every
// k-th size and at the first and last three.
task automatic body_route_lines_sizes();
  ln_step_t    steps       [        $];
  rt_loc_t     loc;
  ln_bitmap_t  present;
  int unsigned chunks      [        $];
  int unsigned targets     [        $];
  int unsigned vrfs        [        $];
  int unsigned pairs_every;
  int unsigned rounds      [        2];
  ln_bitmap_t  spacers     [LsSpacers];
  bit          add;
  int unsigned anchor;
  int unsigned pick;
  string       what;
  string       changed;
  int unsigned pairs;
  rt_setup();
  nr_require_full_load("route_lines_sizes");
  if (!$value$plusargs("LN_PAIRS_EVERY=%d", pairs_every) || pairs_every == 0) pairs_every = 1;
  vrfs = {LsVrf};

  ln_clear_places();
  ln_spread_q.delete();
  ln_spread_live = 1'b0;

  // The /14s and each spacer's first child
  steps = {};
  steps.push_back(ln_parent_step(LsVrf, LsParent, lk_fwd(FwdNexthop, 1)));
  for (int s = 0; s < int'(LsSpacers); s++) begin
    steps.push_back(ln_parent_step(LsVrf, LsSpacer[s], lk_fwd(FwdNexthop, 2 + s)));
    steps.push_back(ln_child_step(OpRouteAdd, LsVrf, LsSpacer[s], 0, ln_child_fwd(0)));
    spacers[s] = ln_bitmap_t'(1);
    for (int unsigned c = 0; c < LnChildren; c++) begin
      ln_spread_q.push_back(ln_site(LsVrf, LsSpacer[s], c, 24, ln_child_addr(LsSpacer[s], c)));
    end
  end
  ln_spread_q.push_back(steps[0].site);
  ln_run("sizes, the parent and the spacers", steps);
  rt_find(LsVrf, FamilyV4, 128'(LsParent), LnParentLevel, loc);
  lk_check(loc.found && !loc.leaf, "sizes: the parent is not a full node on level 3");
  for (int unsigned c = 0; c < LnChildren; c++)
    ln_spread_q.push_back(ln_site(LsVrf, LsParent, c, 24, ln_child_addr(LsParent, c)));
  ch_extra_clear();
  ln_units("sizes, before", vrfs);
  for (int p = 0; p < int'(PoolCount); p++) ln_baseline[p] = ch_reach_units[p];
  ln_stream_start();

  // Small leaf arrays beside the spacers, then none
  present = '0;
  pairs = 0;
  rounds[0] = 0;
  while (rounds[0] < LsSmallRoundsMost &&
         (rounds[0] < LsSmallRoundsLeast || !(&ln_start_row[0]))) begin
    steps = {};
    ln_spacer_steps(spacers, steps);
    add = ($countones(present) == 0) || ($countones(present) < LsSmallLeaves && $urandom_range(1));
    steps.push_back(ln_small_step(present, add, -1));
    what = $sformatf("sizes, small leaf arrays, round %0d to %0d", rounds[0], $countones(present));
    ln_run(what, steps);
    ln_probe(what, loc, present, 1'b1);
    rounds[0]++;
  end
  steps = {};
  while (present != '0) steps.push_back(ln_small_step(present, 1'b0, -1));
  ln_run("sizes, small leaf arrays, none left", steps);
  ln_probe("sizes, small leaf arrays, none left", loc, present, 1'b1);

  // Leaves, growing
  for (int unsigned size = 1; size <= LnChildren; size++) begin
    chunks = {};
    for (int unsigned c = 0; c < LnChildren; c++) if (!present[c]) chunks.push_back(c);
    pick  = chunks[$urandom_range(chunks.size()-1)];
    what  = $sformatf("sizes, leaves, grow to %0d at chunk %0d", size, pick);
    steps = {ln_child_step(OpRouteAdd, LsVrf, LsParent, pick, ln_child_fwd(pick))};
    ln_run(what, steps);
    present[pick] = 1'b1;
    ln_probe(what, loc, present, 1'b1);
    if (!(size % pairs_every == 0 || size <= 3 || size + 3 > LnChildren)) continue;
    ln_targets(present, targets);
    foreach (targets[t]) begin
      what = $sformatf("sizes, %0d leaves, delete and add chunk %0d", size, targets[t]);
      steps = {
        ln_child_step(OpRouteDelete, LsVrf, LsParent, targets[t], '0),
        ln_child_step(OpRouteAdd, LsVrf, LsParent, targets[t], rt_random_fwd())
      };
      ln_run(what, steps);
      ln_probe(what, loc, present, 1'b1);
      pairs++;
    end
  end

  // Full nodes, shrinking
  anchor = $urandom_range(LnChildren - 1);
  for (int unsigned c = 0; c < LnChildren; c++)
    ln_spread_q.push_back(ln_site(LsVrf, LsParent, c, 28, ln_grandchild_addr(LsParent, c)));
  what  = $sformatf("sizes, grandchild under chunk %0d", anchor);
  steps = {ln_grandchild_step(OpRouteAdd, LsVrf, LsParent, anchor, rt_random_fwd())};
  ln_run(what, steps);
  ln_probe(what, loc, present, 1'b0);
  for (int unsigned size = LnChildren; size >= 1; size--) begin
    if (size % pairs_every == 0 || size <= 3 || size + 3 > LnChildren) begin
      ln_targets(present, targets);
      foreach (targets[t]) begin
        if (targets[t] == anchor) begin
          what = $sformatf("sizes, %0d full nodes, delete and add the grandchild", size);
          steps = {
            ln_grandchild_step(OpRouteDelete, LsVrf, LsParent, anchor, '0),
            ln_grandchild_step(OpRouteAdd, LsVrf, LsParent, anchor, rt_random_fwd())
          };
        end else begin
          what = $sformatf("sizes, %0d full nodes, delete and add chunk %0d", size, targets[t]);
          steps = {
            ln_child_step(OpRouteDelete, LsVrf, LsParent, targets[t], '0),
            ln_child_step(OpRouteAdd, LsVrf, LsParent, targets[t], rt_random_fwd())
          };
        end
        ln_run(what, steps);
        ln_probe(what, loc, present, 1'b0);
        pairs++;
      end
    end
    if (size == 1) break;
    ln_present(present, chunks);
    do pick = chunks[$urandom_range(chunks.size()-1)]; while (pick == anchor);
    what  = $sformatf("sizes, full nodes, shrink to %0d at chunk %0d", size - 1, pick);
    steps = {ln_child_step(OpRouteDelete, LsVrf, LsParent, pick, '0)};
    ln_run(what, steps);
    present[pick] = 1'b0;
    ln_probe(what, loc, present, 1'b0);
  end

  // One or two full nodes beside the spacers
  rounds[1] = 0;
  while (rounds[1] < LsSmallRoundsMost &&
         (rounds[1] < LsSmallRoundsLeast || !(&ln_start_row[1]))) begin
    steps = {};
    ln_spacer_steps(spacers, steps);
    add = ($countones(present) == 1);
    steps.push_back(ln_small_step(present, add, anchor));
    what = $sformatf("sizes, small full-node arrays, round %0d to %0d", rounds[1],
                     $countones(present));
    ln_run(what, steps);
    ln_probe(what, loc, present, 1'b0);
    rounds[1]++;
  end

  // Back to the /14 alone and the spacers' first children
  steps = {};
  if ($countones(present) == 2) steps.push_back(ln_small_step(present, 1'b0, anchor));
  steps.push_back(ln_grandchild_step(OpRouteDelete, LsVrf, LsParent, anchor, '0));
  steps.push_back(ln_child_step(OpRouteDelete, LsVrf, LsParent, anchor, '0));
  ln_spacer_reset(spacers, steps);
  ln_run("sizes, the last grandchild and child", steps);
  present = '0;
  ln_probe("sizes, at the end", loc, present, 1'b1);

  ln_stream_checks("route_lines_sizes");
  $display(
      "LINES route_lines_sizes %s build: %0d pairs, %0d rounds of small leaf arrays and %0d of small full-node arrays; %0d leaf arrays start on rows %s end on %s, half rows %s end %s; %0d full-node arrays start on rows %s end on %s",
      (VrfCount < 1024) ? "small" : "large", pairs, rounds[0], rounds[1], ln_placed[0], ln_offsets(
      ln_start_row[0], LnLineRows), ln_offsets(ln_end_row[0], LnLineRows), ln_offsets(
      ln_start_half, LnLineHalves), ln_offsets(ln_end_half, LnLineHalves), ln_placed[1],
      ln_offsets(ln_start_row[1], LnLineRows), ln_offsets(ln_end_row[1], LnLineRows));
  for (int form = 0; form < 2; form++) begin
    lk_check(&ln_start_row[form] && &ln_end_row[form], $sformatf(
             "route_lines_sizes: %s arrays start on rows %s and end on %s of a line, the test needs every row",
             form == 0 ? "leaf" : "full-node",
             ln_offsets(
                 ln_start_row[form], LnLineRows
             ),
             ln_offsets(
                 ln_end_row[form], LnLineRows
             )
             ));
  end

  // Pools back to their figure
  ln_units("sizes, after", vrfs);
  changed = ch_units_changed(ln_baseline);
  lk_check(changed == "", $sformatf(
           "route_lines_sizes: the pools hold other figures than before, in units:%s", changed));
  ln_sweep("sizes, every route at the end", vrfs);
  lk_check(vsb_mismatches == 0, $sformatf(
           "route_lines_sizes: %0d mismatches with the sweep", vsb_mismatches));
endtask

// ---------------------------------------------------------------------------
// Small child arrays of many parents sharing lines
// ---------------------------------------------------------------------------

typedef struct {
  int unsigned vrf;
  bit [31:0]   addr;
  ln_bitmap_t  children;
  int          grandchild;
  rt_loc_t     loc;
} lb_parent_t;

lb_parent_t lb_parents[$];

// Child nodes of a parent, its /24s and the node that holds its grandchild
function automatic ln_bitmap_t lb_nodes(lb_parent_t parent);
  ln_bitmap_t nodes;
  nodes = parent.children;
  if (parent.grandchild >= 0) nodes[parent.grandchild] = 1'b1;
  return nodes;
endfunction

// One random change that leaves the parent with one to three child nodes
function automatic ln_step_t lb_random_step(int unsigned p);
  lb_parent_t  parent;
  ln_bitmap_t  nodes;
  int unsigned chunks [$];
  int unsigned count;
  int unsigned choice;
  int unsigned pick;
  parent = lb_parents[p];
  nodes  = lb_nodes(parent);
  count  = $countones(nodes);
  forever begin
    choice = $urandom_range(99);
    // A grandchild added under a child, or deleted
    if (choice < 20) begin
      if (parent.grandchild < 0) begin
        ln_present(parent.children, chunks);
        if (chunks.size() == 0) continue;
        pick = chunks[$urandom_range(chunks.size()-1)];
        lb_parents[p].grandchild = pick;
        return ln_grandchild_step(OpRouteAdd, parent.vrf, parent.addr, pick, rt_random_fwd());
      end
      if (!parent.children[parent.grandchild] && count == 1) continue;
      lb_parents[p].grandchild = -1;
      return ln_grandchild_step(OpRouteDelete, parent.vrf, parent.addr, parent.grandchild, '0);
    end
    // A child added at a free chunk
    if (choice < 60 && count < LbChildrenMax) begin
      chunks = {};
      for (int unsigned c = 0; c < LnChildren; c++) if (!nodes[c]) chunks.push_back(c);
      pick = chunks[$urandom_range(chunks.size()-1)];
      lb_parents[p].children[pick] = 1'b1;
      return ln_child_step(OpRouteAdd, parent.vrf, parent.addr, pick, rt_random_fwd());
    end
    // A child deleted, which keeps its node when it has the grandchild
    ln_present(parent.children, chunks);
    if (chunks.size() == 0) continue;
    pick = chunks[$urandom_range(chunks.size()-1)];
    if (count == 1 && parent.grandchild != int'(pick)) continue;
    lb_parents[p].children[pick] = 1'b0;
    return ln_child_step(OpRouteDelete, parent.vrf, parent.addr, pick, '0);
  end
endfunction

// Lines of the level-4 bank that hold rows of two parents' arrays, and rows
// whose two halves are leaves of two arrays, from each parent's word
task automatic lb_snapshot(input string what, output int unsigned shared_lines,
                           output int unsigned shared_rows);
  word_t       word;
  gbl_node_t   node;
  int unsigned count;
  int unsigned halves;
  int unsigned first;
  int          half_owner [int unsigned];
  int          line_owner [int unsigned];
  bit          line_shared[int unsigned];
  int unsigned line;
  foreach (lb_parents[p]) begin
    rt_raw_read(lb_parents[p].loc.table_id, lb_parents[p].loc.row, word);
    node = gbl_node_t'(word[NodeWidth-1:0]);
    lk_check(node.child_bitmap == lb_nodes(lb_parents[p]), $sformatf(
             "%s: parent %0d (VRF %0d, %08h/14) has child bitmap %016h, expected %016h",
             what,
             p,
             lb_parents[p].vrf,
             lb_parents[p].addr,
             node.child_bitmap,
             lb_nodes(
                 lb_parents[p]
             )
             ));
    lk_check(node.child_leaf == (lb_parents[p].grandchild < 0), $sformatf(
             "%s: parent %0d has %s, expected %s",
             what,
             p,
             node.child_leaf ? "leaves" : "full nodes",
             (lb_parents[p].grandchild < 0) ? "leaves" : "full nodes"
             ));
    count  = $countones(node.child_bitmap);
    halves = node.child_leaf ? count : 2 * count;
    first  = int'(node.child_base);
    for (int unsigned h = first; h < first + halves; h++) begin
      if (half_owner.exists(h))
        lk_fail($sformatf(
                "%s: half row %0d of level 4 is in the arrays of parents %0d and %0d",
                what,
                h,
                half_owner[h],
                p
                ));
      half_owner[h] = p;
      line = h / LnLineHalves;
      if (line_owner.exists(line) && line_owner[line] != p) line_shared[line] = 1'b1;
      line_owner[line] = p;
    end
  end
  shared_rows = 0;
  foreach (half_owner[h])
    if (h % 2 == 0 && half_owner.exists(h + 1) && half_owner[h+1] != half_owner[h]) shared_rows++;
  shared_lines = line_shared.num();
  $display(
      "LINES %s: %0d parents, %0d level-4 lines in use, %0d of them shared by two arrays, %0d rows with leaves of two arrays",
      what, lb_parents.size(), line_owner.num(), shared_lines, shared_rows);
endtask

// Every parent keeps one to three child nodes through random adds and
// deletes of children and grandchildren, in batches of eight back to back
task automatic body_route_lines_neighbours();
  lb_parent_t  parent;
  ln_step_t    steps        [$];
  ln_step_t    batch        [$];
  int unsigned vrfs         [$];
  int unsigned slash14s     [$];
  int unsigned ops;
  int unsigned shared_lines;
  int unsigned shared_rows;
  int unsigned children;
  int unsigned pick;
  bit          taken;
  rt_loc_t     loc;
  rt_setup();
  nr_require_full_load("route_lines_neighbours");
  ln_spread_q.delete();
  ln_spread_live = 1'b1;
  if (!$value$plusargs("LN_OPS=%d", ops)) ops = LbOpsDefault;

  // Parents, their /14s and first children, in random order
  lb_parents.delete();
  for (int unsigned v = 0; v < LbVrfs; v++) begin
    vrfs.push_back(LbVrfFirst + v);
    for (int unsigned s = 0; s < LbSlash8s; s++) begin
      slash14s = {};
      while (slash14s.size() < LbParentsPerSlash8) begin
        pick  = $urandom_range(LnChildren - 1);
        taken = 1'b0;
        foreach (slash14s[i]) taken |= (slash14s[i] == pick);
        if (!taken) slash14s.push_back(pick);
      end
      foreach (slash14s[i]) begin
        parent.vrf = LbVrfFirst + v;
        parent.addr = (32'(30 + s) << 24) | (32'(slash14s[i]) << 18);
        parent.children = '0;
        parent.grandchild = -1;
        parent.loc = '{default: 0};
        lb_parents.push_back(parent);
      end
    end
  end
  foreach (lb_parents[p]) begin
    steps.push_back(ln_parent_step(
                    lb_parents[p].vrf, lb_parents[p].addr, lk_fwd(FwdNexthop, 1 + p % 64)));
    children = $urandom_range(LbChildrenMax, 1);
    for (int unsigned k = 0; k < children; k++) begin
      do pick = $urandom_range(LnChildren - 1); while (lb_parents[p].children[pick]);
      lb_parents[p].children[pick] = 1'b1;
      steps.push_back(ln_child_step(
                      OpRouteAdd, lb_parents[p].vrf, lb_parents[p].addr, pick, rt_random_fwd()));
    end
    if ($urandom_range(4) == 0) begin
      pick = steps[$].site.chunk;
      lb_parents[p].grandchild = pick;
      steps.push_back(ln_grandchild_step(
                      OpRouteAdd, lb_parents[p].vrf, lb_parents[p].addr, pick, rt_random_fwd()));
    end
  end
  for (int i = steps.size() - 1; i > 0; i--) begin
    pick = $urandom_range(i);
    batch = {steps[i]};
    steps[i] = steps[pick];
    steps[pick] = batch[0];
  end
  ln_run("neighbours, the parents and their first children", steps);

  // The parents' rows stay where they are, because every /14 of a /8 keeps a child
  foreach (lb_parents[p]) begin
    rt_find(lb_parents[p].vrf, FamilyV4, 128'(lb_parents[p].addr), LnParentLevel, loc);
    lk_check(loc.found && !loc.leaf, $sformatf(
             "neighbours: parent %0d is not a full node on level 3", p));
    lb_parents[p].loc = loc;
  end
  lb_snapshot("route_lines_neighbours, after the load", shared_lines, shared_rows);
  lk_check(shared_lines >= LbSharedLinesLeast, $sformatf(
           "neighbours, after the load: %0d lines shared by two arrays, the test needs at least %0d",
           shared_lines,
           LbSharedLinesLeast
           ));
  ch_extra_clear();
  ln_stream_start();

  // Random changes in batches
  for (int unsigned n = 0; n < ops; n += LbBatch) begin
    batch = {};
    for (int unsigned b = 0; b < LbBatch && n + b < ops; b++) begin
      batch.push_back(lb_random_step($urandom_range(lb_parents.size() - 1)));
    end
    ln_run($sformatf("neighbours, batch of %0d from change %0d", batch.size(), n), batch);
  end

  lb_snapshot("route_lines_neighbours, at the end", shared_lines, shared_rows);
  lk_check(shared_lines >= LbSharedLinesLeast, $sformatf(
           "neighbours, at the end: %0d lines shared by two arrays, the test needs at least %0d",
           shared_lines,
           LbSharedLinesLeast
           ));
  ln_stream_checks("route_lines_neighbours");
  $display("LINES route_lines_neighbours %s build: %0d changes of %0d parents in %0d VRFs",
           (VrfCount < 1024) ? "small" : "large", ops, lb_parents.size(), LbVrfs);
  ln_units("neighbours, at the end", vrfs);
  ln_sweep("neighbours, every route at the end", vrfs);
  lk_check(vsb_mismatches == 0, $sformatf(
           "route_lines_neighbours: %0d mismatches with the sweep", vsb_mismatches));
endtask

// ---------------------------------------------------------------------------
// The node rate cases with the scrubber running
// ---------------------------------------------------------------------------

localparam int unsigned LnScrubInterval = 64;

task automatic body_route_rate_child_copy_scrub();
  nr_child_copy("route_rate_child_copy_scrub", LnScrubInterval);
endtask

task automatic body_route_rate_survey_scrub();
  nr_survey("route_rate_survey_scrub", LnScrubInterval);
endtask

// ---------------------------------------------------------------------------
// Test list
// ---------------------------------------------------------------------------

`GBL_RT_TEST(route_lines_sizes)
`GBL_RT_TEST(route_lines_neighbours)
`GBL_RT_TEST(route_rate_child_copy_scrub)
`GBL_RT_TEST(route_rate_survey_scrub)
