// Port rule checks and measurements, included in tb_top

// ---------------------------------------------------------------------------
// Outputs during reset
// ---------------------------------------------------------------------------

function automatic void check_reset_outputs(string when);
  if (key_ready_o !== 1'b0) tb_error($sformatf("key_ready_o is %b %s", key_ready_o, when));
  if (res_valid_o !== 1'b0) tb_error($sformatf("res_valid_o is %b %s", res_valid_o, when));
  if (cmd_tready_o !== 1'b0) tb_error($sformatf("cmd_tready_o is %b %s", cmd_tready_o, when));
  if (cpl_tvalid_o !== 1'b0) tb_error($sformatf("cpl_tvalid_o is %b %s", cpl_tvalid_o, when));
  if (s_axil_awready_o !== 1'b0)
    tb_error($sformatf("s_axil_awready_o is %b %s", s_axil_awready_o, when));
  if (s_axil_wready_o !== 1'b0)
    tb_error($sformatf("s_axil_wready_o is %b %s", s_axil_wready_o, when));
  if (s_axil_bvalid_o !== 1'b0)
    tb_error($sformatf("s_axil_bvalid_o is %b %s", s_axil_bvalid_o, when));
  if (s_axil_arready_o !== 1'b0)
    tb_error($sformatf("s_axil_arready_o is %b %s", s_axil_arready_o, when));
  if (s_axil_rvalid_o !== 1'b0)
    tb_error($sformatf("s_axil_rvalid_o is %b %s", s_axil_rvalid_o, when));
  if (irq_o !== 1'b0) tb_error($sformatf("irq_o is %b %s", irq_o, when));
endfunction

always @(negedge rst_ni) begin
  #1;
  if (!rst_ni) check_reset_outputs("just after reset asserted");
end

always @(posedge clk_i) begin
  if (!rst_ni) check_reset_outputs("during reset");
end

// Control outputs stay known once a reset has been seen, which matters for a
// netlist that starts from unknown values
bit reset_seen = 1'b0;

always @(posedge clk_i) begin
  if (!rst_ni) begin
    reset_seen = 1'b1;
  end else if (reset_seen && $isunknown(
          {
            key_ready_o,
            res_valid_o,
            cmd_tready_o,
            cpl_tvalid_o,
            s_axil_awready_o,
            s_axil_wready_o,
            s_axil_bvalid_o,
            s_axil_arready_o,
            s_axil_rvalid_o,
            irq_o
          }
      )) begin
    tb_error("a control output is unknown out of reset");
  end
end

// ---------------------------------------------------------------------------
// Ready rules on the key and command ports
// ---------------------------------------------------------------------------

longint cmd_ready_first_cycle;
longint slot_last_cycle;
int     ready_high_run;

initial begin
  cmd_ready_first_cycle = -1;
  slot_last_cycle = -1;
  ready_high_run = 0;
end

always @(posedge clk_i) begin : ready_rules
  if (!rst_ni) begin
    cmd_ready_first_cycle = -1;
    slot_last_cycle = -1;
    ready_high_run = 0;
  end else begin
    if (init_done_cycle < 0 && key_ready_o) init_done_cycle = cycle;
    if (cmd_ready_first_cycle < 0 && cmd_tready_o) cmd_ready_first_cycle = cycle;

    // Credits: at most 64 results owed
    if (flight_q.size() > ResultCredits)
      tb_error(
          $sformatf(
          "%0d lookups in flight, more than the %0d result credits", flight_q.size(), ResultCredits
          ));

    // Reserved slot: one clock in 16 while credits are left. Credits return a few clocks after a
    // transfer, so the rule is checked only with a margin below the limit.
    if (init_done_cycle >= 0) begin
      if (!key_ready_o && flight_q.size() <= ResultCredits - 4) begin
        if (slot_last_cycle >= 0 && (cycle - slot_last_cycle) % 16 != 0)
          tb_error(
              $sformatf(
              "key_ready_o low %0d clocks after the previous reserved slot", cycle - slot_last_cycle
              ));
        slot_last_cycle = cycle;
      end
      if (key_ready_o) ready_high_run++;
      else ready_high_run = 0;
      if (ready_high_run > 15) tb_error("key_ready_o high for 16 clocks with no reserved slot");
    end
  end
end

// ---------------------------------------------------------------------------
// AXI4-Lite responses
// ---------------------------------------------------------------------------

longint        axil_aw_count;
longint        axil_w_count;
longint        axil_b_count;
longint        axil_ar_count;
longint        axil_r_count;
bit            axil_b_held;
bit            axil_r_held;
logic   [33:0] axil_r_held_beat;
logic   [ 1:0] axil_b_held_resp;
longint        axil_aw_first_cycle;
longint        axil_ar_first_cycle;
longint        axil_last_ar_cycle;

initial begin
  axil_aw_count = 0;
  axil_w_count = 0;
  axil_b_count = 0;
  axil_ar_count = 0;
  axil_r_count = 0;
  axil_b_held = 1'b0;
  axil_r_held = 1'b0;
  axil_aw_first_cycle = -1;
  axil_ar_first_cycle = -1;
end

always @(posedge clk_i) begin : axil_monitor
  if (!rst_ni) begin
    axil_aw_count = 0;
    axil_w_count = 0;
    axil_b_count = 0;
    axil_ar_count = 0;
    axil_r_count = 0;
    axil_b_held = 1'b0;
    axil_r_held = 1'b0;
    axil_aw_first_cycle = -1;
    axil_ar_first_cycle = -1;
  end else begin
    if (axil_b_held && (!s_axil_bvalid_o || s_axil_bresp_o !== axil_b_held_resp))
      tb_error("write response changed before it was taken");
    if (axil_r_held && (!s_axil_rvalid_o || {s_axil_rdata_o, s_axil_rresp_o} !== axil_r_held_beat))
      tb_error("read data changed before it was taken");
    if (s_axil_bvalid_o && (axil_aw_count <= axil_b_count || axil_w_count <= axil_b_count))
      tb_error("write response before both address and data were taken");
    if (s_axil_rvalid_o && axil_ar_count <= axil_r_count)
      tb_error("read data before the address was taken");
    if (s_axil_awvalid_i && s_axil_awready_o && axil_aw_first_cycle < 0)
      axil_aw_first_cycle = cycle;
    if (s_axil_arvalid_i && s_axil_arready_o && axil_ar_first_cycle < 0)
      axil_ar_first_cycle = cycle;
    if (s_axil_arvalid_i && s_axil_arready_o) axil_last_ar_cycle = cycle;
    if (s_axil_awvalid_i && s_axil_awready_o) axil_aw_count++;
    if (s_axil_wvalid_i && s_axil_wready_o) axil_w_count++;
    if (s_axil_bvalid_o && s_axil_bready_i) axil_b_count++;
    if (s_axil_arvalid_i && s_axil_arready_o) axil_ar_count++;
    if (s_axil_rvalid_o && s_axil_rready_i) axil_r_count++;
    axil_b_held = s_axil_bvalid_o && !s_axil_bready_i;
    axil_b_held_resp = s_axil_bresp_o;
    axil_r_held = s_axil_rvalid_o && !s_axil_rready_i;
    axil_r_held_beat = {s_axil_rdata_o, s_axil_rresp_o};
  end
end

// ---------------------------------------------------------------------------
// Rate and latency
// ---------------------------------------------------------------------------

// Accepted keys over a window, with the key queue kept full by the caller
task automatic measure_rate(input string label, input int unsigned window, output real rate);
  longint first;
  longint count;
  first = keys_accepted;
  repeat (window) @(posedge clk_i);
  count = keys_accepted - first;
  rate  = real'(count) / real'(window);
  $display(
      "RATE %s: %0d lookups in %0d clocks = %0.4f per clock (target %0.4f = 15/16), %0.1f M lookups/s at %0.0f MHz (target %0.0f)",
      label, count, window, rate, TargetRate, rate * ClockMhz, ClockMhz, TargetMlps);
endtask

function automatic void tb_report();
  string family_name[2];
  family_name[0] = "IPv4";
  family_name[1] = "IPv6";
  for (int f = 0; f < 2; f++) begin
    if (lat_count[f] > 0) begin
      $display(
          "LATENCY %s: min %0d max %0d mean %0.2f clocks over %0d results into an empty FIFO (target at most %0d, specified %0d); largest with backpressure %0d",
          family_name[f], lat_min[f], lat_max[f], real'(lat_sum[f]) / real'(lat_count[f]),
          lat_count[f], TargetLatencyMax, SpecLatency, lat_any_max[f]);
    end
  end
  $display("SUMMARY keys accepted %0d, results %0d, completions %0d, errors %0d", keys_accepted,
           results_done, tb_cmd_count, tb_errors);
endfunction

// ---------------------------------------------------------------------------
// Results across state-changing commands
// ---------------------------------------------------------------------------

// A command that changes the state seen by lookups moves the model to a new
// version. A key accepted after the command's completion must see that
// version or a later one. A key that left the pipeline before the command's
// header was accepted must see an earlier one. Any other key was in flight
// across the command and may see the state before or after it, and nothing
// else.
typedef struct {
  logic [7:0] opcode;
  logic [7:0] tag;
  int         version;
  longint     header_cycle;
  longint     cpl_cycle;
} vsb_cmd_t;

typedef struct {
  tb_lookup           item;
  bit [PortCount-1:0] live;
  int                 floor;
} vsb_item_t;

gbl_ref_pkg::gbl_ref_model vsb_model;
vsb_cmd_t                  vsb_cmds       [$];
vsb_item_t                 vsb_q          [$];
int                        vsb_floor;
int                        vsb_base;
longint                    vsb_checked;
longint                    vsb_spanning;
longint                    vsb_saw_older;
longint                    vsb_saw_newer;
longint                    vsb_mismatches;

initial begin
  vsb_model = null;
  vsb_floor = 0;
  vsb_base  = 0;
  vsb_clear_counts();
end

function automatic void vsb_clear_counts();
  vsb_checked = 0;
  vsb_spanning = 0;
  vsb_saw_older = 0;
  vsb_saw_newer = 0;
  vsb_mismatches = 0;
endfunction

// Everything up to the model's current version has completed
function automatic void vsb_settle();
  vsb_floor = vsb_model.version;
endfunction

// A command pushed with this opcode and tag takes the model to version
function automatic void vsb_track(logic [7:0] opcode, logic [7:0] tag, int version);
  vsb_cmd_t command;
  command.opcode = opcode;
  command.tag = tag;
  command.version = version;
  command.header_cycle = -1;
  command.cpl_cycle = -1;
  vsb_cmds.push_back(command);
endfunction

// A key whose result is checked against the versions it may see
function automatic tb_lookup vsb_send(gbl_key_t key, string label = "");
  vsb_item_t entry;
  entry.item = key_send(key);
  entry.item.label = label;
  entry.live = port_live_i;
  entry.floor = vsb_floor;
  vsb_q.push_back(entry);
  return entry.item;
endfunction

always @(posedge clk_i) begin : vsb_monitor
  gbl_cmd_hdr_t header;
  gbl_cpl_hdr_t cpl_header;
  if (!rst_ni) begin
    vsb_cmds.delete();
    vsb_q.delete();
    vsb_base = 0;
  end else begin
    if (cmd_tvalid_i && cmd_tready_o && cmd_tuser_i) begin
      header = gbl_cmd_hdr_t'(cmd_tdata_i);
      foreach (vsb_cmds[i]) begin
        if (vsb_cmds[i].header_cycle < 0 && vsb_cmds[i].opcode == header.opcode &&
            vsb_cmds[i].tag == header.tag) begin
          vsb_cmds[i].header_cycle = cycle;
          break;
        end
      end
    end
    if (cpl_tvalid_o && cpl_tready_i && cpl_tuser_o) begin
      cpl_header = gbl_cpl_hdr_t'(cpl_tdata_o);
      foreach (vsb_cmds[i]) begin
        if (vsb_cmds[i].header_cycle >= 0 && vsb_cmds[i].cpl_cycle < 0 &&
            vsb_cmds[i].opcode == cpl_header.opcode && vsb_cmds[i].tag == cpl_header.tag) begin
          vsb_cmds[i].cpl_cycle = cycle;
          break;
        end
      end
    end
    while (vsb_q.size() != 0 && vsb_q[0].item.done_cycle >= 0) vsb_check(vsb_q.pop_front());
    vsb_trim();
  end
end

// Commands completed before the oldest key still owed were accepted fold into the base
function automatic void vsb_trim();
  longint oldest;
  oldest = cycle;
  if (vsb_q.size() != 0 && vsb_q[0].item.accept_cycle >= 0) oldest = vsb_q[0].item.accept_cycle;
  while (vsb_cmds.size() != 0 && vsb_cmds[0].cpl_cycle >= 0 && vsb_cmds[0].cpl_cycle < oldest) begin
    if (vsb_cmds[0].version > vsb_base) vsb_base = vsb_cmds[0].version;
    void'(vsb_cmds.pop_front());
  end
endfunction

function automatic void vsb_check(vsb_item_t entry);
  tb_lookup    item;
  longint      leave;
  int          low;
  int          high;
  int          seen;
  gbl_result_t expected;
  gbl_result_t care;
  string       message;
  item = entry.item;
  if (vsb_model == null) begin
    tb_error("versioned result check with no model");
    return;
  end

  // Table reads end when the result is written into the FIFO
  leave = item.accept_cycle + SpecLatency;
  if (item.offer_cycle >= 0 && item.offer_cycle < leave) leave = item.offer_cycle;
  low = entry.floor > vsb_base ? entry.floor : vsb_base;
  foreach (vsb_cmds[i]) begin
    if (vsb_cmds[i].cpl_cycle >= 0 && vsb_cmds[i].cpl_cycle < item.accept_cycle &&
        vsb_cmds[i].version > low)
      low = vsb_cmds[i].version;
  end
  high = low;
  foreach (vsb_cmds[i]) begin
    if (vsb_cmds[i].header_cycle >= 0 && vsb_cmds[i].header_cycle <= leave &&
        vsb_cmds[i].version > high)
      high = vsb_cmds[i].version;
  end

  seen = -1;
  for (int v = low; v <= high; v++) begin
    expected = vsb_model.predict_at(item.key, entry.live, v);
    care = vsb_model.last_care;
    expected.key_id = item.key.key_id;
    if (((item.result ^ expected) & care) == '0) begin
      seen = v;
      break;
    end
  end
  vsb_checked++;
  if (high > low) vsb_spanning++;
  if (seen >= 0 && high > low && seen == low) vsb_saw_older++;
  if (seen > low) vsb_saw_newer++;
  if (seen < 0) begin
    vsb_mismatches++;
    message = $sformatf(
        "result mismatch %s seq %0d, accepted %0d, offered %0d, versions %0d to %0d\n    got      %s",
        item.label,
        item.seq,
        item.accept_cycle,
        item.offer_cycle,
        low,
        high,
        tb_result_str(
            item.result
        )
    );
    for (int v = low; v <= high && v <= low + 3; v++) begin
      expected = vsb_model.predict_at(item.key, entry.live, v);
      expected.key_id = item.key.key_id;
      message = {message, $sformatf("\n    version %0d %s", v, tb_result_str(expected))};
    end
    message = {
      message,
      $sformatf(
          "\n    key vrf %0d family %0d dst %032h", item.key.vrf, item.key.family, item.key.dst_addr
      )
    };
    tb_error(message);
  end
endfunction

// Wait until every versioned key has been checked
task automatic vsb_drain(input longint timeout = 200000);
  longint start;
  start = cycle;
  while (vsb_q.size() != 0 && cycle - start < timeout) @(posedge clk_i);
  if (vsb_q.size() != 0)
    tb_error($sformatf("%0d versioned keys unchecked after %0d clocks", vsb_q.size(), timeout));
endtask

function automatic void vsb_report(string label);
  $display(
      "VERSIONS %s: %0d results checked, %0d in flight across a command (%0d matched the older state, %0d a newer one), %0d mismatches",
      label, vsb_checked, vsb_spanning, vsb_saw_older, vsb_saw_newer, vsb_mismatches);
endfunction
