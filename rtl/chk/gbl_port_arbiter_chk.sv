// Assertions for gbl_port_arbiter
module gbl_port_arbiter_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit RequestEarly = 1'b0,
    parameter bit ResponseRegister = 1'b0,
    parameter int unsigned Lanes = 1,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned SramWidth = Lanes * Width,
    localparam int unsigned Rows = (Depth + Lanes - 1) / Lanes,
    localparam int unsigned RowAddrBits = (Rows > 1) ? $clog2(Rows) : 1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           lk_req_i,
    input logic                           lk_we_i,
    input logic         [   AddrBits-1:0] lk_addr_i,
    input logic         [      Width-1:0] lk_wdata_i,
    input gbl_mnt_req_t [    MntReqs-1:0] mnt_req_i,
    input logic         [    MntReqs-1:0] mnt_gnt_o,
    input gbl_mnt_rsp_t [    MntReqs-1:0] mnt_rsp_o,
    input logic         [  SramWidth-1:0] mnt_row_wdata_i,
    input logic         [  SramWidth-1:0] mnt_row_rdata_o,
    input logic                           sram_req_o,
    input logic                           sram_we_o,
    input logic                           sram_fill_o,
    input logic         [RowAddrBits-1:0] sram_addr_o,
    input logic         [      Lanes-1:0] sram_lanes_o,
    input logic         [  SramWidth-1:0] sram_wdata_o,
    input logic         [  SramWidth-1:0] sram_rdata_i
);

  // A waiting requester sees each of the other round-robin requesters win once at most
  localparam int unsigned PassLimit = MntReqs - 2;
  localparam int unsigned PassWidth = $clog2(MntReqs + 1);

  // A fill names a row of the first 2,048-row tile
  localparam int unsigned TileRows = 2048;
  localparam int unsigned FillRows = (Depth < TileRows) ? Depth : TileRows;

  // Lane bits at the bottom of a word address, and the mask bits of a request
  localparam int unsigned LaneShift = (Lanes > 1) ? $clog2(Lanes) : 0;
  localparam int unsigned LaneBits = (Lanes > 1) ? LaneShift : 1;
  localparam int unsigned MaskLanes = ResultLanes;
  localparam logic [MaskLanes-1:0] TableLanes = MaskLanes'((64'(1) << Lanes) - 1);

  logic [    MntReqs-1:0] read_grant;
  logic [    MntReqs-1:0] read_grant_c1;
  logic [    MntReqs-1:0] read_grant_c2;
  logic [    MntReqs-1:0] read_grant_c3;
  logic [   LaneBits-1:0] read_lane_c1;
  logic [   LaneBits-1:0] read_lane_c2;
  logic [   LaneBits-1:0] read_lane_c3;
  logic [  SramWidth-1:0] sram_rdata_c3;
  logic                   shared_grant;

  // Access-cycle views: with RequestEarly the lookup and the port carry the
  // next cycle's access, so their registered copies are checked against the grant
  logic                   lk_req_a;
  logic                   lk_we_a;
  logic [   AddrBits-1:0] lk_addr_a;
  logic [      Width-1:0] lk_wdata_a;
  logic [  SramWidth-1:0] row_wdata_a;
  logic                   sram_req_a;
  logic                   sram_we_a;
  logic                   sram_fill_a;
  logic [RowAddrBits-1:0] sram_addr_a;
  logic [      Lanes-1:0] sram_lanes_a;
  logic [  SramWidth-1:0] sram_wdata_a;
  logic                   init_gnt_a;

  if (RequestEarly) begin : g_early
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lk_req_a     <= 1'b0;
        lk_we_a      <= 1'b0;
        lk_addr_a    <= '0;
        lk_wdata_a   <= '0;
        row_wdata_a  <= '0;
        sram_req_a   <= 1'b0;
        sram_we_a    <= 1'b0;
        sram_fill_a  <= 1'b0;
        sram_addr_a  <= '0;
        sram_lanes_a <= '0;
        sram_wdata_a <= '0;
        init_gnt_a   <= 1'b0;
      end else begin
        lk_req_a     <= lk_req_i;
        lk_we_a      <= lk_we_i;
        lk_addr_a    <= lk_addr_i;
        lk_wdata_a   <= lk_wdata_i;
        row_wdata_a  <= mnt_row_wdata_i;
        sram_req_a   <= sram_req_o;
        sram_we_a    <= sram_we_o;
        sram_fill_a  <= sram_fill_o;
        sram_addr_a  <= sram_addr_o;
        sram_lanes_a <= sram_lanes_o;
        sram_wdata_a <= sram_wdata_o;
        init_gnt_a   <= mnt_gnt_o[MntInit];
      end
    end
  end else begin : g_direct
    assign lk_req_a     = lk_req_i;
    assign lk_we_a      = lk_we_i;
    assign lk_addr_a    = lk_addr_i;
    assign lk_wdata_a   = lk_wdata_i;
    assign row_wdata_a  = mnt_row_wdata_i;
    assign sram_req_a   = sram_req_o;
    assign sram_we_a    = sram_we_o;
    assign sram_fill_a  = sram_fill_o;
    assign sram_addr_a  = sram_addr_o;
    assign sram_lanes_a = sram_lanes_o;
    assign sram_wdata_a = sram_wdata_o;
    assign init_gnt_a   = mnt_gnt_o[MntInit];
  end

  // Row, lane and data of a word address, computed apart from the design's mux
  function automatic logic [RowAddrBits-1:0] row_of(input logic [MntAddrWidth-1:0] addr);
    return RowAddrBits'(addr >> LaneShift);
  endfunction

  function automatic logic [LaneBits-1:0] lane_of(input logic [MntAddrWidth-1:0] addr);
    return LaneBits'(addr & MntAddrWidth'(Lanes - 1));
  endfunction

  function automatic logic [Lanes-1:0] lane_bit(input logic [MntAddrWidth-1:0] addr);
    for (int lane = 0; lane < Lanes; lane++) lane_bit[lane] = 32'(lane_of(addr)) == lane;
  endfunction

  function automatic logic [SramWidth-1:0] every_lane(input logic [Width-1:0] word);
    for (int lane = 0; lane < Lanes; lane++) every_lane[lane*Width+:Width] = word;
  endfunction

  function automatic logic [Width-1:0] lane_word(input logic [SramWidth-1:0] row,
                                                 input logic [LaneBits-1:0] lane);
    lane_word = '0;
    for (int idx = 0; idx < Lanes; idx++) begin
      if (32'(lane) == idx) lane_word = row[idx*Width+:Width];
    end
  endfunction

  // A row access is a request with lanes set, honoured from the engine alone
  function automatic logic row_access(input gbl_mnt_req_t req);
    return req.lanes != '0;
  endfunction

  function automatic logic [Lanes-1:0] row_lanes(input gbl_mnt_req_t req);
    return req.lanes[Lanes-1:0];
  endfunction

  // Lane of the maintenance read granted in this clock, zero when there is none
  function automatic logic [LaneBits-1:0] granted_lane(input logic [MntReqs-1:0] gnt,
                                                       input gbl_mnt_req_t [MntReqs-1:0] req);
    granted_lane = '0;
    for (int idx = 0; idx < MntReqs; idx++) begin
      if (gnt[idx] && !req[idx].we) granted_lane = lane_of(req[idx].addr);
    end
  endfunction

  function automatic logic any_request(input gbl_mnt_req_t [MntReqs-1:0] req);
    logic found;
    found = 1'b0;
    for (int idx = MntInit + 1; idx < MntReqs; idx++) found |= req[idx].valid;
    return found;
  endfunction

  // Grants of the access clock. Initialization's grant comes in the choosing
  // clock, a clock before its access on a table that chooses early.
  function automatic logic [MntReqs-1:0] access_grants(input logic [MntReqs-1:0] gnt,
                                                       input logic init_gnt);
    access_grants          = gnt;
    access_grants[MntInit] = init_gnt;
  endfunction

  function automatic logic [MntReqs-1:0] shared_requests(input gbl_mnt_req_t [MntReqs-1:0] req);
    shared_requests = '0;
    for (int idx = MntInit + 1; idx < MntReqs; idx++) shared_requests[idx] = req[idx].valid;
    return shared_requests;
  endfunction

  function automatic logic [MntReqs-1:0] shared_grants(input logic [MntReqs-1:0] gnt);
    shared_grants          = gnt;
    shared_grants[MntInit] = 1'b0;
    return shared_grants;
  endfunction

  // Properties read the ports and flops alone, because Verilator 5.052 can sample a
  // net derived in this module after the clock edge.
  for (genvar req = 0; req < MntReqs; req++) begin : g_read
    assign read_grant[req] = mnt_gnt_o[req] && !mnt_req_i[req].we;
  end

  assign shared_grant = shared_grants(mnt_gnt_o) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_grant_c1 <= '0;
      read_grant_c2 <= '0;
      read_grant_c3 <= '0;
      read_lane_c1  <= '0;
      read_lane_c2  <= '0;
      read_lane_c3  <= '0;
      sram_rdata_c3 <= '0;
    end else begin
      read_grant_c1 <= read_grant;
      read_grant_c2 <= read_grant_c1;
      read_grant_c3 <= read_grant_c2;
      read_lane_c1  <= granted_lane(mnt_gnt_o, mnt_req_i);
      read_lane_c2  <= read_lane_c1;
      read_lane_c3  <= read_lane_c2;
      sram_rdata_c3 <= sram_rdata_i;
    end
  end

  // Grants
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      access_grants(mnt_gnt_o, init_gnt_a)
  ))
  else $error("more than one maintenance grant");

  a_lookup_owns_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_req_a |-> access_grants(mnt_gnt_o, init_gnt_a) == '0)
  else $error("maintenance granted while the lookup uses the port");

  // Initialization has the port to itself, and on every free clock
  a_init_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lk_req_i && mnt_req_i[MntInit].valid |-> mnt_gnt_o[MntInit])
  else $error("initialization not granted first");

  a_init_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_i[MntInit].valid |-> shared_grants(mnt_gnt_o) == '0 ##1 shared_grants(
      mnt_gnt_o
  ) == '0)
  else $error("a request other than initialization granted while initialization runs");

  if (RequestEarly) begin : g_early_use
    // The request granted in this cycle is used up and not seen again
    a_free_cycle_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !lk_req_i && !mnt_req_i[MntInit].valid && any_request(
        mnt_req_i
    ) && ((shared_grants(
        mnt_gnt_o
    ) == '0) || !$onehot(
        shared_requests(mnt_req_i)
    )) |=> shared_grants(
        mnt_gnt_o
    ) != '0)
    else $error("free cycle left unused with a request waiting");
  end else begin : g_direct_use
    a_free_cycle_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !lk_req_i && !mnt_req_i[MntInit].valid && any_request(
        mnt_req_i
    ) |-> mnt_gnt_o != '0)
    else $error("free cycle left unused with a request waiting");
  end

  // SRAM port
  a_sram_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sram_req_a == (lk_req_a || (access_grants(mnt_gnt_o, init_gnt_a) != '0)))
  else $error("SRAM request does not match the grant");

  a_sram_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lk_req_a |-> (sram_we_a == lk_we_a) && !sram_fill_a &&
      (sram_addr_a == row_of(MntAddrWidth'(lk_addr_a))) &&
      (sram_lanes_a == lane_bit(MntAddrWidth'(lk_addr_a))) &&
      (sram_wdata_a == every_lane(lk_wdata_a)))
  else $error("SRAM port does not carry the lookup access");

  // Fills
  a_sram_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sram_fill_o == (mnt_gnt_o[MntInit] && mnt_req_i[MntInit].fill))
  else $error("SRAM fill does not match a granted initialization fill");

  a_fill_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_i[MntInit].valid && mnt_req_i[MntInit].fill |-> mnt_req_i[MntInit].we)
  else $error("fill requested as a read");

  // A fill names a row and writes every lane of it
  a_fill_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_gnt_o[MntInit] && mnt_req_i[MntInit].fill |->
      (sram_addr_o == mnt_req_i[MntInit].addr[RowAddrBits-1:0]) && (sram_lanes_o == '1))
  else $error("SRAM fill does not write every lane of its row");

  a_fill_first_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_i[MntInit].valid && mnt_req_i[MntInit].fill |->
      32'(mnt_req_i[MntInit].addr) < FillRows)
  else $error("fill row beyond the first tile");

  for (genvar req = 0; req < MntReqs; req++) begin : g_req
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_gnt_o[req] |-> mnt_req_i[req].valid)
    else $error("grant %0d without a request", req);

    // Initialization's grant and the port's choice share a clock
    if (req == MntInit) begin : g_init_port
      a_sram_maintenance :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_gnt_o[req] && !mnt_req_i[req].fill |-> (sram_we_o == mnt_req_i[req].we) &&
          (sram_addr_o == row_of(mnt_req_i[req].addr)) &&
          (sram_lanes_o == lane_bit(mnt_req_i[req].addr)) &&
          (sram_wdata_o == every_lane(mnt_req_i[req].wdata[Width-1:0])))
      else $error("SRAM port does not carry the granted request %0d", req);

      a_sram_fill_data :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_gnt_o[req] && mnt_req_i[req].fill |-> sram_we_o &&
          (sram_wdata_o == every_lane(mnt_req_i[req].wdata[Width-1:0])))
      else $error("SRAM port does not carry the granted fill");
    end else if (req == MntEngine) begin : g_engine_port
      a_sram_maintenance :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_gnt_o[req] && !row_access(mnt_req_i[req]) |-> (sram_we_a == mnt_req_i[req].we) &&
          (sram_addr_a == row_of(mnt_req_i[req].addr)) &&
          (sram_lanes_a == lane_bit(mnt_req_i[req].addr)) &&
          (sram_wdata_a == every_lane(mnt_req_i[req].wdata[Width-1:0])))
      else $error("SRAM port does not carry the granted request %0d", req);

      // A row access writes the row bus's marked lanes
      a_sram_row :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_gnt_o[req] && row_access(mnt_req_i[req]) |-> (sram_we_a == mnt_req_i[req].we) &&
          (sram_addr_a == row_of(mnt_req_i[req].addr)) &&
          (sram_lanes_a == row_lanes(mnt_req_i[req])) && (sram_wdata_a == row_wdata_a))
      else $error("SRAM port does not carry the granted row access");
    end else begin : g_shared_port
      a_sram_maintenance :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_gnt_o[req] |-> (sram_we_a == mnt_req_i[req].we) &&
          (sram_addr_a == row_of(mnt_req_i[req].addr)) &&
          (sram_lanes_a == lane_bit(mnt_req_i[req].addr)) &&
          (sram_wdata_a == every_lane(mnt_req_i[req].wdata[Width-1:0])))
      else $error("SRAM port does not carry the granted request %0d", req);
    end

    // Row accesses come from the engine alone, never with a fill, and name
    // lanes of the table's row
    if (req != MntEngine) begin : g_no_row
      a_no_row :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_req_i[req].valid |-> !row_access(mnt_req_i[req]))
      else $error("requester %0d asks for a row access", req);
    end

    a_row_no_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_req_i[req].valid && mnt_req_i[req].fill |-> !row_access(mnt_req_i[req]))
    else $error("requester %0d asks for a row access with a fill", req);

    a_row_lanes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_req_i[req].valid |-> (mnt_req_i[req].lanes & ~TableLanes) == '0)
    else $error("requester %0d marks a lane beyond the table's row", req);

    a_row_first_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_req_i[req].valid && row_access(mnt_req_i[req]) |-> lane_of(mnt_req_i[req].addr) == '0)
    else $error("requester %0d row access does not name lane 0 of its row", req);

    if (req != MntInit) begin : g_no_fill
      a_no_fill :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_req_i[req].valid |-> !mnt_req_i[req].fill)
      else $error("requester %0d asks for a fill", req);
    end

    a_address_in_table :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_gnt_o[req] |-> 32'(mnt_req_i[req].addr) < Depth)
    else $error("requester %0d granted a row beyond the table", req);

    // Requests are held, unchanged, until granted. A waiting write may be
    // withdrawn, as the group engine withdraws an aging write after a hit.
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_req_i[req].valid && !mnt_gnt_o[req] |=>
        (mnt_req_i[req].valid && $stable(
        mnt_req_i[req]
    )) || (!mnt_req_i[req].valid && $past(
        mnt_req_i[req].we
    )))
    else $error("requester %0d withdrew a waiting read or changed a waiting request", req);

    // Read return, a clock later through the response register
    if (ResponseRegister) begin : g_rsp_reg
      a_read_return :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_rsp_o[req].rvalid == read_grant_c3[req])
      else $error("read response %0d not exactly three clocks after its grant", req);

      a_read_data :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_rsp_o[req].rvalid |->
          mnt_rsp_o[req].rdata == MntDataWidth'(lane_word(sram_rdata_c3, read_lane_c3)))
      else $error("read response %0d does not carry the SRAM word", req);

      a_read_row :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_rsp_o[req].rvalid |-> mnt_row_rdata_o == sram_rdata_c3)
      else $error("read response %0d does not carry the SRAM row", req);
    end else begin : g_rsp_direct
      a_read_return :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_rsp_o[req].rvalid == read_grant_c2[req])
      else $error("read response %0d not exactly two clocks after its grant", req);

      a_read_data :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_rsp_o[req].rvalid |->
          mnt_rsp_o[req].rdata == MntDataWidth'(lane_word(sram_rdata_i, read_lane_c2)))
      else $error("read response %0d does not carry the SRAM word", req);

      a_read_row :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          mnt_rsp_o[req].rvalid |-> mnt_row_rdata_o == sram_rdata_i)
      else $error("read response %0d does not carry the SRAM row", req);
    end

    // Round-robin bound
    if (req != MntInit) begin : g_fair
      logic [PassWidth-1:0] passed_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          passed_q <= '0;
        end else if (!mnt_req_i[req].valid || mnt_gnt_o[req]) begin
          passed_q <= '0;
        end else if (shared_grant && (passed_q != '1)) begin
          passed_q <= passed_q + 1'b1;
        end
      end

      a_round_robin :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(passed_q) <= PassLimit)
      else $error("requester %0d passed over more than %0d times", req, PassLimit);
    end
  end

  // A row write's data is held with its request until the grant, because the
  // arbiter takes it in the choosing clock
  a_row_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mnt_req_i[MntEngine].valid && mnt_req_i[MntEngine].we && row_access(mnt_req_i[MntEngine]) &&
      !mnt_gnt_o[MntEngine] |=> !mnt_req_i[MntEngine].valid || $stable(mnt_row_wdata_i))
  else $error("row write data changed while its request waited");

  // A masked row write, a row read and a word read of the last lane
  if (Lanes > 1) begin : g_lane_covers
    c_row_write :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_gnt_o[MntEngine] && mnt_req_i[MntEngine].we && row_access(mnt_req_i[MntEngine]) &&
        !$onehot(row_lanes(mnt_req_i[MntEngine])) && (row_lanes(mnt_req_i[MntEngine]) != '1));

    c_row_read :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        mnt_gnt_o[MntEngine] && !mnt_req_i[MntEngine].we && row_access(mnt_req_i[MntEngine]));

    c_lane_read :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        (read_grant_c2 != '0) && (read_lane_c2 == LaneBits'(Lanes - 1)));
  end

  // Grant wait under the reserved slot
  // While lookups leave at least one clock in 16 free and initialization is
  // idle, a held request other than initialization is chosen by the third
  // free clock, so it waits at most GrantWait - 1 clocks. A request during
  // which lookups took 16 clocks in a row or initialization asked is not held
  // to the bound. With RequestEarly the grant leaves a register one clock
  // after the choice, so the wait is one clock longer.
  localparam int unsigned BusyLimit = 15;
  localparam int unsigned GrantWait = 3 * (BusyLimit + 1) + (RequestEarly ? 1 : 0);
  localparam int unsigned RunWidth = 8;

  logic [RunWidth-1:0] busy_q;
  logic                busy_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (!lk_req_i) begin
      busy_q <= '0;
    end else if (busy_q != '1) begin
      busy_q <= busy_q + 1'b1;
    end
  end

  assign busy_over = lk_req_i && (32'(busy_q) >= BusyLimit);

  for (genvar req = MntEngine; req < MntReqs; req++) begin : g_wait
    logic [RunWidth-1:0] wait_q;
    logic                premise_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q    <= '0;
        premise_q <= 1'b1;
      end else if (!mnt_req_i[req].valid || mnt_gnt_o[req]) begin
        wait_q    <= '0;
        premise_q <= 1'b1;
      end else begin
        if (wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
        premise_q <= premise_q && !busy_over && !mnt_req_i[MntInit].valid;
      end
    end

    a_grant_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        premise_q && !busy_over && !mnt_req_i[MntInit].valid && mnt_req_i[req].valid &&
        !mnt_gnt_o[req] |-> 32'(wait_q) < GrantWait - 1)
    else
      $error(
          "requester %0d waited %0d clocks for a grant with a free clock in every 16",
          req,
          GrantWait
      );
  end

endmodule

bind gbl_port_arbiter gbl_port_arbiter_chk #(
    .Depth(Depth),
    .Width(Width),
    .RequestEarly(RequestEarly),
    .ResponseRegister(ResponseRegister),
    .Lanes(Lanes)
) u_chk (.*);
