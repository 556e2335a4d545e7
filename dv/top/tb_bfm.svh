// Bus-functional models, included in tb_top

// ---------------------------------------------------------------------------
// Stream knobs and random seeds
// ---------------------------------------------------------------------------

// Each process has its own random generator, so every process that draws numbers seeds its own
function automatic void seed_process(int unsigned salt);
  int unsigned value;
  if (!$value$plusargs("SEED=%d", value)) value = 1;
  process::self().srandom(value * 7919 + salt);
endfunction

int unsigned key_gap_pct;
int unsigned res_ready_pct;
int unsigned cmd_gap_pct;
int unsigned cpl_ready_pct;
int unsigned axil_max_delay;
bit res_hold;
bit cpl_hold;
bit log_results;

function automatic void bfm_configure();
  if (!$value$plusargs("KEY_GAP_PCT=%d", key_gap_pct)) key_gap_pct = 0;
  if (!$value$plusargs("RES_READY_PCT=%d", res_ready_pct)) res_ready_pct = 100;
  if (!$value$plusargs("CMD_GAP_PCT=%d", cmd_gap_pct)) cmd_gap_pct = 0;
  if (!$value$plusargs("CPL_READY_PCT=%d", cpl_ready_pct)) cpl_ready_pct = 100;
  if (!$value$plusargs("AXIL_MAX_DELAY=%d", axil_max_delay)) axil_max_delay = 3;
  res_hold = 1'b0;
  cpl_hold = 1'b0;
  log_results = 1'b1;
endfunction

// ---------------------------------------------------------------------------
// Key stream
// ---------------------------------------------------------------------------

tb_lookup key_q[$];
tb_lookup flight_q[$];
tb_lookup res_log[$];
int unsigned lookup_seq;
longint keys_accepted;
longint results_done;
longint last_done_cycle;
longint last_accept_cycle;

initial begin
  key_valid_i = 1'b0;
  key_data_i = '0;
  keys_accepted = 0;
  results_done = 0;
  last_done_cycle = -1000;
  last_accept_cycle = -1;
  lookup_seq = 0;
end

// Queue a lookup; expectations go on the returned item before its result arrives
function automatic tb_lookup key_send(gbl_key_t key);
  tb_lookup item;
  item = new(key);
  item.seq = lookup_seq++;
  key_q.push_back(item);
  return item;
endfunction

initial begin : key_driver
  tb_lookup item;
  seed_process(1);
  forever begin
    @(posedge clk_i);
    if (key_valid_i && key_ready_o) begin
      if (key_q.size() == 0) begin
        tb_error("key accepted with no key queued");
      end else begin
        item = key_q.pop_front();
        item.accept_cycle = cycle;
        flight_q.push_back(item);
        keys_accepted++;
        last_accept_cycle = cycle;
      end
    end

    // Valid holds until accepted, unless a reset emptied the queue
    if (key_valid_i && !key_ready_o && key_q.size() > 0) begin
      key_valid_i <= 1'b1;
    end else if (key_q.size() > 0 && ($urandom_range(99) >= key_gap_pct)) begin
      key_valid_i <= 1'b1;
      key_data_i  <= key_q[0].key;
    end else begin
      key_valid_i <= 1'b0;
      key_data_i <= gbl_key_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
    end
  end
end

// ---------------------------------------------------------------------------
// Result stream and in-order scoreboard
// ---------------------------------------------------------------------------

bit res_held;
gbl_result_t res_held_data;
longint tb_fwd_count;
longint tb_drop_count;
longint tb_trap_count;
longint tb_backup_count;
longint tb_reason_count[8];
longint lat_min[2];
longint lat_max[2];
longint lat_sum[2];
longint lat_count[2];
longint lat_any_max[2];

initial begin
  res_ready_i = 1'b0;
  res_held = 1'b0;
  for (int f = 0; f < 2; f++) begin
    lat_min[f] = -1;
    lat_max[f] = -1;
    lat_sum[f] = 0;
    lat_count[f] = 0;
    lat_any_max[f] = -1;
  end
  tb_clear_counts();
end

function automatic void tb_clear_counts();
  tb_fwd_count = 0;
  tb_drop_count = 0;
  tb_trap_count = 0;
  tb_backup_count = 0;
  foreach (tb_reason_count[r]) tb_reason_count[r] = 0;
endfunction

function automatic void result_offered(tb_lookup item);
  longint latency;
  int     family;
  item.offer_cycle = cycle;
  latency = item.offer_cycle - item.accept_cycle;
  family = int'(item.key.family);
  if (latency > lat_any_max[family]) lat_any_max[family] = latency;

  // The latency is fixed only when the result FIFO was empty on arrival
  item.clean_latency = last_done_cycle < item.accept_cycle + SpecLatency;
  if (item.clean_latency) begin
    if (lat_min[family] < 0 || latency < lat_min[family]) lat_min[family] = latency;
    if (latency > lat_max[family]) lat_max[family] = latency;
    lat_sum[family] += latency;
    lat_count[family]++;
    if (latency != SpecLatency) begin
      tb_error($sformatf(
               "key %04h offered %0d clocks after acceptance into an empty FIFO, specified %0d",
               item.key.key_id,
               latency,
               SpecLatency
               ));
    end
  end
endfunction

function automatic void result_done(tb_lookup item, gbl_result_t value);
  item.result = value;
  item.done_cycle = cycle;
  last_done_cycle = cycle;
  results_done++;

  if (value.key_id !== item.key.key_id) begin
    tb_error($sformatf(
             "result out of order: got key_id %04h, oldest accepted key is %04h (seq %0d)",
             value.key_id,
             item.key.key_id,
             item.seq
             ));
  end else if (!item.accepts(value)) begin
    tb_error($sformatf(
             "result mismatch %s seq %0d\n    got      %s\n    expected %s",
             item.label,
             item.seq,
             tb_result_str(
                 value
             ),
             tb_result_str(
                 item.expect_q[0]
             )
             ));
  end else if (verbose) begin
    tb_info($sformatf("result %s", tb_result_str(value)));
  end

  // Rules that hold for every result
  if (value.action == ActForward && value.reason != RsnNone)
    tb_error($sformatf("forwarded result with reason %0d", value.reason));
  if (value.action != ActForward && value.reason == RsnNone)
    tb_error($sformatf("dropped or trapped result with reason none: %s", tb_result_str(value)));
  if (value.action != ActForward && (value.nexthop != '0 || value.hop != '0))
    tb_error($sformatf("drop or trap with nonzero next-hop fields: %s", tb_result_str(value)));
  if (value.action == 2'd3) tb_error("result with action 3");

  case (value.action)
    ActForward: tb_fwd_count++;
    ActDrop: tb_drop_count++;
    ActTrap: tb_trap_count++;
    default: ;
  endcase
  if (value.action == ActForward && value.backup) tb_backup_count++;
  tb_reason_count[value.reason[2:0]]++;
  if (value.reason[3]) tb_error($sformatf("reason %0d is not defined", value.reason));
  if (log_results) res_log.push_back(item);
endfunction

initial begin : result_sink
  tb_lookup item;
  seed_process(2);
  forever begin
    @(posedge clk_i);
    if (rst_ni) begin
      if (res_held) begin
        if (!res_valid_o) tb_error("res_valid_o fell before the result was transferred");
        else if (res_data_o !== res_held_data)
          tb_error($sformatf(
                   "result payload changed while held: was %s, now %s",
                   tb_result_str(
                       res_held_data
                   ),
                   tb_result_str(
                       res_data_o
                   )
                   ));
      end
      if (res_valid_o) begin
        if (flight_q.size() == 0) begin
          tb_error($sformatf(
                   "result with no accepted key outstanding: %s", tb_result_str(res_data_o)));
        end else begin
          item = flight_q[0];
          if (item.offer_cycle < 0) result_offered(item);
          if (res_ready_i) begin
            void'(flight_q.pop_front());
            result_done(item, res_data_o);
          end
        end
      end
      res_held = res_valid_o && !res_ready_i;
      res_held_data = res_data_o;
    end else begin
      res_held = 1'b0;
    end

    res_ready_i <= !res_hold && ($urandom_range(99) < res_ready_pct);
  end
end

// Wait until every queued key has its result
task automatic wait_results(longint timeout = 20000);
  longint start;
  start = cycle;
  while ((key_q.size() != 0 || flight_q.size() != 0) && cycle - start < timeout) @(posedge clk_i);
  if (key_q.size() != 0 || flight_q.size() != 0)
    tb_error(
        $sformatf(
        "%0d keys queued and %0d in flight after %0d clocks", key_q.size(), flight_q.size(), timeout
        ));
  repeat (4) @(posedge clk_i);
endtask

// ---------------------------------------------------------------------------
// Command stream
// ---------------------------------------------------------------------------

tb_beat_t cmd_q[$];
longint cmd_beats_accepted;
longint cmd_last_cycle_q[$];
int unsigned tag_next;

initial begin
  cmd_tvalid_i = 1'b0;
  cmd_tdata_i = '0;
  cmd_tlast_i = 1'b0;
  cmd_tuser_i = 1'b0;
  cmd_beats_accepted = 0;
  tag_next = 1;
end

function automatic logic [7:0] next_tag();
  tag_next = (tag_next + 1) % 256;
  return 8'(tag_next);
endfunction

function automatic void cmd_push_beat(logic [63:0] data, bit last, bit user);
  tb_util::push_beat(cmd_q, data, last, user);
endfunction

// A well-formed packet
function automatic void cmd_push(logic [63:0] header, logic [63:0] payload[$]);
  tb_util::push_packet(cmd_q, header, payload);
endfunction

initial begin : cmd_driver
  tb_beat_t beat;
  seed_process(3);
  forever begin
    @(posedge clk_i);
    if (cmd_tvalid_i && cmd_tready_o) begin
      if (cmd_q.size() == 0) begin
        tb_error("command beat accepted with none queued");
      end else begin
        beat = cmd_q.pop_front();
        cmd_beats_accepted++;
        if (beat.last) cmd_last_cycle_q.push_back(cycle);
      end
    end

    if (cmd_tvalid_i && !cmd_tready_o && cmd_q.size() > 0) begin
      cmd_tvalid_i <= 1'b1;
    end else if (cmd_q.size() > 0 && ($urandom_range(99) >= cmd_gap_pct)) begin
      cmd_tvalid_i <= 1'b1;
      cmd_tdata_i  <= cmd_q[0].data;
      cmd_tlast_i  <= cmd_q[0].last;
      cmd_tuser_i  <= cmd_q[0].user;
    end else begin
      cmd_tvalid_i <= 1'b0;
      cmd_tdata_i  <= {$urandom, $urandom};
      cmd_tlast_i  <= 1'($urandom);
      cmd_tuser_i  <= 1'($urandom);
    end
  end
end

task automatic wait_cmd_sent(longint timeout = 20000);
  longint start;
  start = cycle;
  while (cmd_q.size() != 0 && cycle - start < timeout) @(posedge clk_i);
  if (cmd_q.size() != 0)
    tb_error($sformatf("%0d command beats not accepted after %0d clocks", cmd_q.size(), timeout));
endtask

// ---------------------------------------------------------------------------
// Completion stream
// ---------------------------------------------------------------------------

tb_cpl cpl_q[$];
tb_cpl cpl_open;
bit cpl_held;
logic [65:0] cpl_held_beat;
longint tb_cmd_count;
longint tb_cmd_err_count;
int cpl_cut_count;

initial begin
  cpl_tready_i = 1'b0;
  cpl_held = 1'b0;
  cpl_open = null;
  tb_cmd_count = 0;
  tb_cmd_err_count = 0;
  cpl_cut_count = 0;
end

function automatic void cpl_close(tb_cpl packet);
  packet.beats = 1 + packet.data_q.size();
  if (packet.hdr.rsvd != '0)
    tb_error($sformatf("completion tag %02h: reserved bits %02h", packet.hdr.tag, packet.hdr.rsvd));
  if (packet.hdr.info != '0)
    tb_error($sformatf("completion tag %02h: info %08h", packet.hdr.tag, packet.hdr.info));
  if (packet.hdr.opcode == OpRawRead && packet.hdr.status == StOk) begin
    if (packet.beats != 1 + RawBeats)
      tb_error($sformatf("raw read completion tag %02h has %0d beats", packet.hdr.tag, packet.beats
               ));
  end else if (packet.hdr.opcode == OpRawRead) begin
    if (packet.beats != 1 && packet.beats != 1 + RawBeats)
      tb_error($sformatf(
               "failed raw read completion tag %02h has %0d beats", packet.hdr.tag, packet.beats));
  end else if (packet.beats != 1) begin
    tb_error($sformatf(
             "completion opcode %02h tag %02h has %0d beats",
             packet.hdr.opcode,
             packet.hdr.tag,
             packet.beats
             ));
  end
  if (verbose)
    tb_info($sformatf(
            "completion opcode %02h tag %02h status %02h beats %0d",
            packet.hdr.opcode,
            packet.hdr.tag,
            packet.hdr.status,
            packet.beats
            ));
  cpl_q.push_back(packet);
endfunction

initial begin : cpl_monitor
  seed_process(4);
  forever begin
    @(posedge clk_i);
    if (!rst_ni) begin
      if (cpl_open != null) cpl_cut_count++;
      cpl_open = null;
      cpl_held = 1'b0;
    end else begin
      if (cpl_held) begin
        if (!cpl_tvalid_o) tb_error("cpl_tvalid_o fell before the beat was transferred");
        else if ({cpl_tdata_o, cpl_tlast_o, cpl_tuser_o} !== cpl_held_beat)
          tb_error("completion beat changed while held");
      end
      if (cpl_tvalid_o && cpl_tready_i) begin
        if (cpl_tuser_o) begin
          if (cpl_open != null) tb_error("completion header inside an open completion packet");
          cpl_open = new();
          cpl_open.hdr = gbl_cpl_hdr_t'(cpl_tdata_o);
          cpl_open.cycle = cycle;
          tb_cmd_count++;
          if (cpl_open.hdr.status != StOk) tb_cmd_err_count++;
        end else if (cpl_open == null) begin
          tb_error($sformatf("completion beat %016h without a header", cpl_tdata_o));
        end else begin
          cpl_open.data_q.push_back(cpl_tdata_o);
        end
        if (cpl_tlast_o && cpl_open != null) begin
          cpl_close(cpl_open);
          cpl_open = null;
        end
      end
      cpl_held = cpl_tvalid_o && !cpl_tready_i;
      cpl_held_beat = {cpl_tdata_o, cpl_tlast_o, cpl_tuser_o};
    end
    cpl_tready_i <= !cpl_hold && ($urandom_range(99) < cpl_ready_pct);
  end
end

task automatic cpl_get(output tb_cpl packet, input longint timeout = 20000);
  longint start;
  start = cycle;
  while (cpl_q.size() == 0 && cycle - start < timeout) @(posedge clk_i);
  if (cpl_q.size() == 0) begin
    tb_error($sformatf("no completion within %0d clocks", timeout));
    packet = null;
  end else begin
    packet = cpl_q.pop_front();
  end
endtask

// Completion for a command pushed earlier, checked against its opcode and tag
task automatic cpl_expect(input logic [7:0] opcode, input logic [7:0] tag,
                          input gbl_status_e status, input string what, output tb_cpl packet);
  string message;
  cpl_get(packet);
  message = tb_util::cpl_mismatch(packet, opcode, tag);
  if (message == "" && packet.hdr.status != status)
    message = $sformatf("status %02h, expected %02h", packet.hdr.status, status);
  if (message != "") tb_error({what, ": ", message});
endtask

function automatic gbl_status_e cpl_status(tb_cpl packet);
  return packet == null ? gbl_status_e'(8'hFF) : packet.hdr.status;
endfunction

tb_cmd_req cmd_req_q[$];
logic [63:0] cmd_no_payload[$];

// Each call site holds a copy of the task it calls, so the table access tasks that tests call
// many times leave building the command and checking its completion to the command server. A
// job is queued with its request, and the caller waits on the request as cmd_run does.
typedef enum int unsigned {
  CmdJobRawRead,
  CmdJobRawWrite,
  CmdJobNexthop
} cmd_job_e;

typedef struct {
  tb_cmd_req   request;
  cmd_job_e    kind;
  int unsigned table_id;
  int unsigned row;
  logic [1:0]  mode;
  word_t       word;
  bit          check;
  string       what;
} cmd_job_t;

cmd_job_t cmd_job_q[$];

function automatic void cmd_job_prepare(cmd_job_t job);
  case (job.kind)
    CmdJobRawRead: begin
      job.request.opcode = OpRawRead;
      job.request.arg = tb_raw_arg(job.table_id, job.row, 2'd0);
    end
    CmdJobRawWrite: begin
      job.request.opcode = OpRawWrite;
      job.request.arg = tb_raw_arg(job.table_id, job.row, job.mode);
      job.request.payload = tb_util::word_beats(job.word);
    end
    default: begin
      job.request.opcode = OpNexthopWrite;
      job.request.arg = 40'(job.row);
      job.request.payload.push_back(job.word[63:0]);
    end
  endcase
endfunction

// A job with its check flag set reports a failed status, and a read also a word unlike job.word
function automatic void cmd_job_finish(cmd_job_t job);
  gbl_status_e status;
  word_t       value;
  if (!job.check) return;
  status = cpl_status(job.request.packet);
  case (job.kind)
    CmdJobRawRead: begin
      value = job.request.packet == null ? '0 : job.request.packet.word();
      if (status != StOk)
        tb_error(
            $sformatf(
            "%s: raw read table %0d row %0d status %02h", job.what, job.table_id, job.row, status));
      else if (value !== job.word)
        tb_error($sformatf(
                 "%s: table %0d row %0d read %048h, expected %048h",
                 job.what,
                 job.table_id,
                 job.row,
                 value,
                 job.word
                 ));
    end
    CmdJobRawWrite: begin
      if (status != StOk)
        tb_error($sformatf("raw write table %0d row %0d: status %02h", job.table_id, job.row, status
                 ));
    end
    default: begin
      if (status != StOk) tb_error($sformatf("next-hop write %0d: status %02h", job.row, status));
    end
  endcase
endfunction

// Runs one command at a time for cmd_run and the table access tasks
initial begin : command_server
  tb_cmd_req       request;
  cmd_job_t        job;
  bit              has_job;
  logic      [7:0] tag;
  string           message;
  forever begin
    while (cmd_req_q.size() == 0) @(clk_i);
    request = cmd_req_q[0];
    has_job = cmd_job_q.size() != 0 && cmd_job_q[0].request == request;
    if (has_job) begin
      job = cmd_job_q.pop_front();
      cmd_job_prepare(job);
    end
    tag = next_tag();
    cmd_push(tb_header(request.opcode, tag, request.fence, request.arg), request.payload);
    cpl_get(request.packet);
    message = tb_util::cpl_mismatch(request.packet, request.opcode, tag);
    if (message != "") tb_error(message);
    if (has_job) cmd_job_finish(job);
    void'(cmd_req_q.pop_front());
    request.done = 1'b1;
  end
end

task automatic cmd_run(input logic [7:0] opcode, input logic [39:0] arg,
                       input logic [63:0] payload[$], input bit fence, output tb_cpl packet);
  tb_cmd_req request;
  request = new(opcode, arg, payload, fence);
  cmd_req_q.push_back(request);
  while (!request.done) @(clk_i);
  packet = request.packet;
endtask

// A table access task fills cmd_job_next and queues it before it first waits, so callers in
// parallel never see each other's job
cmd_job_t cmd_job_next;

function automatic tb_cmd_req cmd_job_push();
  cmd_job_next.request = new(8'h00, '0, cmd_no_payload, 1'b0);
  cmd_job_q.push_back(cmd_job_next);
  cmd_req_q.push_back(cmd_job_next.request);
  return cmd_job_next.request;
endfunction

// Table access
function automatic void raw_payload(word_t word, ref logic [63:0] payload[$]);
  payload = tb_util::word_beats(word);
endfunction

task automatic raw_read(input int unsigned table_id, input int unsigned row, output word_t word,
                        output gbl_status_e status);
  tb_cmd_req request;
  cmd_job_next.kind = CmdJobRawRead;
  cmd_job_next.table_id = table_id;
  cmd_job_next.row = row;
  cmd_job_next.check = 1'b0;
  request = cmd_job_push();
  while (!request.done) @(clk_i);
  status = cpl_status(request.packet);
  word   = request.packet == null ? '0 : request.packet.word();
endtask

task automatic raw_write(input int unsigned table_id, input int unsigned row, input word_t word,
                         input logic [1:0] mode, output gbl_status_e status);
  tb_cmd_req request;
  cmd_job_next.kind = CmdJobRawWrite;
  cmd_job_next.table_id = table_id;
  cmd_job_next.row = row;
  cmd_job_next.mode = mode;
  cmd_job_next.word = word;
  cmd_job_next.check = 1'b0;
  request = cmd_job_push();
  while (!request.done) @(clk_i);
  status = cpl_status(request.packet);
endtask

task automatic raw_write_ok(input int unsigned table_id, input int unsigned row, input word_t word,
                            input logic [1:0] mode = RawParityCompute);
  tb_cmd_req request;
  cmd_job_next.kind = CmdJobRawWrite;
  cmd_job_next.table_id = table_id;
  cmd_job_next.row = row;
  cmd_job_next.mode = mode;
  cmd_job_next.word = word;
  cmd_job_next.check = 1'b1;
  request = cmd_job_push();
  while (!request.done) @(clk_i);
endtask

function automatic word_t raw_read_expect(word_t written, int unsigned table_id, logic [1:0] mode);
  word_t value;
  int unsigned width;
  width = tb_table_width(table_id);
  value = tb_set_parity(written, width);
  if (mode == RawParityFlip) value[width-1] = ~value[width-1];
  if (mode == RawParityVerbatim) value = written & tb_width_mask(width);
  return value;
endfunction

task automatic raw_check(input int unsigned table_id, input int unsigned row, input word_t expected,
                         input string what);
  tb_cmd_req request;
  cmd_job_next.kind = CmdJobRawRead;
  cmd_job_next.table_id = table_id;
  cmd_job_next.row = row;
  cmd_job_next.word = expected;
  cmd_job_next.check = 1'b1;
  cmd_job_next.what = what;
  request = cmd_job_push();
  while (!request.done) @(clk_i);
endtask

task automatic nexthop_write(input int unsigned index, input gbl_nexthop_t hop,
                             output gbl_status_e status);
  tb_cmd_req request;
  cmd_job_next.kind = CmdJobNexthop;
  cmd_job_next.row = index;
  cmd_job_next.word = word_t'(64'(hop));
  cmd_job_next.check = 1'b0;
  request = cmd_job_push();
  while (!request.done) @(clk_i);
  status = cpl_status(request.packet);
endtask

task automatic nexthop_write_ok(input int unsigned index, input gbl_nexthop_t hop);
  tb_cmd_req request;
  cmd_job_next.kind = CmdJobNexthop;
  cmd_job_next.row = index;
  cmd_job_next.word = word_t'(64'(hop));
  cmd_job_next.check = 1'b1;
  request = cmd_job_push();
  while (!request.done) @(clk_i);
endtask

task automatic seed_write(input int unsigned vrf, input gbl_seed_t seed_value,
                          output gbl_status_e status);
  tb_cpl        packet;
  logic  [63:0] payload[$];
  payload.push_back(64'(seed_value));
  cmd_run(OpSeedWrite, 40'(vrf), payload, 1'b0, packet);
  status = cpl_status(packet);
endtask

// ---------------------------------------------------------------------------
// AXI4-Lite master
// ---------------------------------------------------------------------------

tb_axil_req axil_wr_q[$];
tb_axil_req axil_rd_q[$];

// Checks that reg_read, reg_check and reg_write leave to the channel servers, so that each call
// site holds only its request and its wait. A check is queued with its request.
typedef struct {
  tb_axil_req  request;
  bit          compare;
  logic [31:0] expected;
  logic [31:0] mask;
  string       what;
} axil_check_t;

axil_check_t axil_rd_check_q[$];
tb_axil_req axil_wr_check_q[$];

function automatic void axil_read_check(axil_check_t check);
  string message;
  if (check.request.resp !== AxiRespOkay)
    tb_error($sformatf("read of %03h answered %0d", check.request.addr, check.request.resp));
  if (check.compare) begin
    message = tb_util::reg_mismatch(check.what, check.request.addr, check.request.data,
                                    check.expected, check.mask);
    if (message != "") tb_error(message);
  end
endfunction

initial begin
  s_axil_awvalid_i = 1'b0;
  s_axil_awaddr_i  = '0;
  s_axil_awprot_i  = '0;
  s_axil_wvalid_i  = 1'b0;
  s_axil_wdata_i   = '0;
  s_axil_wstrb_i   = '0;
  s_axil_bready_i  = 1'b0;
  s_axil_arvalid_i = 1'b0;
  s_axil_araddr_i  = '0;
  s_axil_arprot_i  = '0;
  s_axil_rready_i  = 1'b0;
end

// The channels are driven by two server processes, so that the request tasks stay small
// wherever they are inlined. A server looks for work on both clock edges, which lets a request
// made in the middle of a clock drive its valid before the next rising edge.
initial begin : axil_write_server
  tb_axil_req request;
  longint     start;
  seed_process(5);
  forever begin
    while (axil_wr_q.size() == 0) @(clk_i);
    request = axil_wr_q[0];
    start   = cycle;
    fork
      begin
        repeat (request.aw_delay) @(posedge clk_i);
        s_axil_awvalid_i <= 1'b1;
        s_axil_awaddr_i  <= request.addr;
        s_axil_awprot_i  <= 3'($urandom);
        do @(posedge clk_i); while (!s_axil_awready_o && cycle - start < 1000);
        s_axil_awvalid_i <= 1'b0;
        s_axil_awaddr_i  <= 12'($urandom);
      end
      begin
        repeat (request.w_delay) @(posedge clk_i);
        s_axil_wvalid_i <= 1'b1;
        s_axil_wdata_i  <= request.data;
        s_axil_wstrb_i  <= request.strb;
        do @(posedge clk_i); while (!s_axil_wready_o && cycle - start < 1000);
        s_axil_wvalid_i <= 1'b0;
        s_axil_wdata_i  <= $urandom;
      end
      begin
        repeat (request.resp_delay) @(posedge clk_i);
        s_axil_bready_i <= 1'b1;
        do @(posedge clk_i); while (!s_axil_bvalid_o && cycle - start < 1000);
        request.resp = s_axil_bresp_o;
        s_axil_bready_i <= 1'b0;
      end
    join
    if (cycle - start >= 1000)
      tb_error($sformatf("AXI4-Lite write to %03h did not complete", request.addr));
    if (axil_wr_check_q.size() != 0 && axil_wr_check_q[0] == request) begin
      void'(axil_wr_check_q.pop_front());
      if (request.resp !== AxiRespOkay)
        tb_error($sformatf("write of %03h answered %0d", request.addr, request.resp));
    end
    void'(axil_wr_q.pop_front());
    request.done = 1'b1;
  end
end

initial begin : axil_read_server
  tb_axil_req request;
  longint     start;
  seed_process(6);
  forever begin
    while (axil_rd_q.size() == 0) @(clk_i);
    request = axil_rd_q[0];
    start   = cycle;
    fork
      begin
        repeat (request.aw_delay) @(posedge clk_i);
        s_axil_arvalid_i <= 1'b1;
        s_axil_araddr_i  <= request.addr;
        s_axil_arprot_i  <= 3'($urandom);
        do @(posedge clk_i); while (!s_axil_arready_o && cycle - start < 1000);
        s_axil_arvalid_i <= 1'b0;
        s_axil_araddr_i  <= 12'($urandom);
      end
      begin
        repeat (request.resp_delay) @(posedge clk_i);
        s_axil_rready_i <= 1'b1;
        do @(posedge clk_i); while (!s_axil_rvalid_o && cycle - start < 1000);
        request.data = s_axil_rdata_o;
        request.resp = s_axil_rresp_o;
        s_axil_rready_i <= 1'b0;
      end
    join
    if (cycle - start >= 1000)
      tb_error($sformatf("AXI4-Lite read of %03h did not complete", request.addr));
    if (axil_rd_check_q.size() != 0 && axil_rd_check_q[0].request == request)
      axil_read_check(axil_rd_check_q.pop_front());
    void'(axil_rd_q.pop_front());
    request.done = 1'b1;
  end
end

// Address and data go out independently, each after its own random delay
task automatic axil_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          output logic [1:0] resp, input int max_delay = -1,
                          input int aw_delay = -1, input int w_delay = -1);
  tb_axil_req request;
  request = new(addr, max_delay < 0 ? int'(axil_max_delay) : max_delay);
  request.data = data;
  request.strb = strb;
  if (aw_delay >= 0) request.aw_delay = aw_delay;
  if (w_delay >= 0) request.w_delay = w_delay;
  axil_wr_q.push_back(request);
  while (!request.done) @(clk_i);
  resp = request.resp;
endtask

task automatic axil_read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                         input int max_delay = -1);
  tb_axil_req request;
  request = new(addr, max_delay < 0 ? int'(axil_max_delay) : max_delay);
  axil_rd_q.push_back(request);
  while (!request.done) @(clk_i);
  data = request.data;
  resp = request.resp;
endtask

// A register read fills axil_check_next and queues it before it first waits. The request's
// delays are drawn here, from the caller's random generator.
axil_check_t axil_check_next;

function automatic tb_axil_req axil_check_push(logic [11:0] addr);
  axil_check_next.request = new(addr, axil_max_delay);
  axil_rd_check_q.push_back(axil_check_next);
  axil_rd_q.push_back(axil_check_next.request);
  return axil_check_next.request;
endfunction

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  tb_axil_req request;
  axil_check_next.compare = 1'b0;
  request = axil_check_push(addr);
  while (!request.done) @(clk_i);
  data = request.data;
endtask

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
  tb_axil_req request;
  request = new(addr, axil_max_delay);
  request.data = data;
  request.strb = strb;
  axil_wr_check_q.push_back(request);
  axil_wr_q.push_back(request);
  while (!request.done) @(clk_i);
endtask

task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected, input string what,
                         input logic [31:0] mask = '1);
  tb_axil_req request;
  axil_check_next.compare = 1'b1;
  axil_check_next.expected = expected;
  axil_check_next.mask = mask;
  axil_check_next.what = what;
  request = axil_check_push(addr);
  while (!request.done) @(clk_i);
endtask

// ---------------------------------------------------------------------------
// Liveness and reset
// ---------------------------------------------------------------------------

longint reset_release_cycle;
longint init_done_cycle;
longint init_clocks;

initial begin
  port_live_i = '1;
  reset_release_cycle = -1;
  init_done_cycle = -1;
  init_clocks = -1;
end

function automatic void set_port_live(int unsigned port, bit live);
  port_live_i[port] = live;
endfunction

// Assert reset in the middle of a clock, as an asynchronous source would
task automatic reset_assert(bit flush_inputs = 1'b1);
  @(posedge clk_i);
  #(ClkPeriod / 3);
  rst_ni = 1'b0;
  if (flight_q.size() != 0)
    tb_info($sformatf("reset discards %0d lookups in flight", flight_q.size()));
  flight_q.delete();
  if (flush_inputs) begin
    key_q.delete();
    cmd_q.delete();
  end
  s_axil_awvalid_i = 1'b0;
  s_axil_wvalid_i  = 1'b0;
  s_axil_arvalid_i = 1'b0;
  s_axil_bready_i  = 1'b0;
  s_axil_rready_i  = 1'b0;
  tb_clear_counts();
  tb_cmd_count = 0;
  tb_cmd_err_count = 0;
  init_done_cycle = -1;
endtask

task automatic reset_release();
  @(posedge clk_i);
  #(ClkPeriod / 3);
  rst_ni = 1'b1;
  reset_release_cycle = cycle;
endtask

task automatic reset_cycle(int clocks = 5, bit flush_inputs = 1'b1);
  reset_assert(flush_inputs);
  repeat (clocks) @(posedge clk_i);
  reset_release();
endtask

// Initialization writes every row of the deepest table
function automatic longint init_bound();
  longint deepest;
  deepest = ResultWords;
  foreach (NodeRows[l]) if (NodeRows[l] > deepest) deepest = NodeRows[l];
  if (UnderlayBuckets > deepest) deepest = UnderlayBuckets;
  if (NexthopCount > deepest) deepest = NexthopCount;
  return 2 * deepest + 4096;
endfunction

task automatic wait_init();
  logic   [31:0] value;
  longint        start;
  longint        bound;
  start = cycle;
  bound = init_bound();
  value = '0;
  while (!value[0] && cycle - start < bound) begin
    reg_read(RegStatus, value);
    if (!value[0]) repeat (64) @(posedge clk_i);
  end
  if (!value[0]) begin
    tb_error($sformatf("STATUS bit 0 still clear %0d clocks after reset", cycle - start));
    tb_finish();
  end
  while (init_done_cycle < 0 && cycle - start < bound + 64) @(posedge clk_i);
  init_clocks = init_done_cycle - reset_release_cycle;
  tb_info($sformatf(
          "initialization done %0d clocks after reset (deepest table %0d rows)",
          init_clocks,
          (bound - 4096) / 2
          ));
endtask
