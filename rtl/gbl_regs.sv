// AXI4-Lite registers, event counters and interrupt
//
// Write address and write data each wait in a one-entry holding register, and
// the write is done in the clock after both are held. A read address is held
// for one clock while its data is selected, then returned on R. Block events
// pass one capture stage before they reach the counters, the parity log and the
// interrupt status, so the chip's stream handshakes never feed a counter adder.
module gbl_regs
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               s_axil_awvalid_i,
    output logic                               s_axil_awready_o,
    input  logic           [AxilAddrWidth-1:0] s_axil_awaddr_i,
    input  logic           [              2:0] s_axil_awprot_i,
    input  logic                               s_axil_wvalid_i,
    output logic                               s_axil_wready_o,
    input  logic           [AxilDataWidth-1:0] s_axil_wdata_i,
    input  logic           [              3:0] s_axil_wstrb_i,
    output logic                               s_axil_bvalid_o,
    input  logic                               s_axil_bready_i,
    output logic           [              1:0] s_axil_bresp_o,
    input  logic                               s_axil_arvalid_i,
    output logic                               s_axil_arready_o,
    input  logic           [AxilAddrWidth-1:0] s_axil_araddr_i,
    input  logic           [              2:0] s_axil_arprot_i,
    output logic                               s_axil_rvalid_o,
    input  logic                               s_axil_rready_i,
    output logic           [AxilDataWidth-1:0] s_axil_rdata_o,
    output logic           [              1:0] s_axil_rresp_o,
    input  logic                               init_done_i,
    input  logic                               lk_admit_i,
    input  logic                               res_fire_i,
    input  gbl_result_t                        res_data_i,
    input  logic                               cpl_fire_i,
    input  logic                               cpl_first_i,
    input  logic           [ CmdDataWidth-1:0] cpl_data_i,
    input  logic                               drop_beat_i,
    input  gbl_perr_t      [  PerrSources-1:0] perr_i,
    input  gbl_pool_stat_t [    PoolCount-1:0] pool_stat_i,
    input  logic           [AxilDataWidth-1:0] route_leak_i,
    input  logic           [AxilDataWidth-1:0] unbalanced_i,
    output logic                               miss_trap_o,
    output logic           [              7:0] miss_code_o,
    output logic           [             15:0] scrub_interval_o,
    output logic           [ ActTimeWidth-1:0] act_time_o,
    output logic           [ ActTimeWidth-1:0] idle_period_o,
    output logic           [AxilDataWidth-1:0] aging_interval_o,
    output logic                               irq_o
);

  localparam int unsigned IndexWidth = AxilAddrWidth - 2;
  localparam int unsigned StrobeWidth = AxilDataWidth / 8;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned ReasonCounts = 8;
  localparam int unsigned PerrIncWidth = $clog2(PerrSources + 1);
  localparam int unsigned ScrubPortWidth = 16;
  localparam int unsigned MissCodeWidth = 8;

  // Register word indices
  localparam logic [IndexWidth-1:0] IdxId = IndexWidth'('h000 >> 2);
  localparam logic [IndexWidth-1:0] IdxVersion = IndexWidth'('h004 >> 2);
  localparam logic [IndexWidth-1:0] IdxVrfs = IndexWidth'('h008 >> 2);
  localparam logic [IndexWidth-1:0] IdxPorts = IndexWidth'('h00C >> 2);
  localparam logic [IndexWidth-1:0] IdxNexthops = IndexWidth'('h010 >> 2);
  localparam logic [IndexWidth-1:0] IdxUgroups = IndexWidth'('h014 >> 2);
  localparam logic [IndexWidth-1:0] IdxOgroups = IndexWidth'('h018 >> 2);
  localparam logic [IndexWidth-1:0] IdxCtrl = IndexWidth'('h020 >> 2);
  localparam logic [IndexWidth-1:0] IdxStatus = IndexWidth'('h024 >> 2);
  localparam logic [IndexWidth-1:0] IdxScrubInterval = IndexWidth'('h028 >> 2);
  localparam logic [IndexWidth-1:0] IdxTimeTick = IndexWidth'('h02C >> 2);
  localparam logic [IndexWidth-1:0] IdxTime = IndexWidth'('h030 >> 2);
  localparam logic [IndexWidth-1:0] IdxIdlePeriod = IndexWidth'('h034 >> 2);
  localparam logic [IndexWidth-1:0] IdxAgingInterval = IndexWidth'('h038 >> 2);
  localparam logic [IndexWidth-1:0] IdxIntStatus = IndexWidth'('h040 >> 2);
  localparam logic [IndexWidth-1:0] IdxIntEnable = IndexWidth'('h044 >> 2);
  localparam logic [IndexWidth-1:0] IdxPerrCount = IndexWidth'('h050 >> 2);
  localparam logic [IndexWidth-1:0] IdxPerrLog = IndexWidth'('h054 >> 2);
  localparam logic [IndexWidth-1:0] IdxPerrAddr = IndexWidth'('h058 >> 2);
  localparam logic [IndexWidth-1:0] IdxLookupCount = IndexWidth'('h060 >> 2);
  localparam logic [IndexWidth-1:0] IdxFwdCount = IndexWidth'('h064 >> 2);
  localparam logic [IndexWidth-1:0] IdxDropCount = IndexWidth'('h068 >> 2);
  localparam logic [IndexWidth-1:0] IdxTrapCount = IndexWidth'('h06C >> 2);
  localparam logic [IndexWidth-1:0] IdxBackupCount = IndexWidth'('h070 >> 2);
  localparam logic [IndexWidth-1:0] IdxReasonCount = IndexWidth'('h080 >> 2);
  localparam logic [IndexWidth-1:0] IdxCmdCount = IndexWidth'('h0A0 >> 2);
  localparam logic [IndexWidth-1:0] IdxCmdErrCount = IndexWidth'('h0A4 >> 2);
  localparam logic [IndexWidth-1:0] IdxDropBeatCount = IndexWidth'('h0A8 >> 2);
  localparam logic [IndexWidth-1:0] IdxAgingUnbalanced = IndexWidth'('h0B0 >> 2);
  localparam logic [IndexWidth-1:0] IdxRouteLeak = IndexWidth'('h0B4 >> 2);
  localparam logic [IndexWidth-1:0] IdxPoolBase = IndexWidth'('h100 >> 2);
  localparam logic [IndexWidth-1:0] IdxPoolEnd = IndexWidth'(('h100 >> 2) + 4 * PoolCount);

  // Fixed values
  localparam logic [AxilDataWidth-1:0] BlockId = 32'h4742_4C45;
  localparam logic [AxilDataWidth-1:0] BlockVersion = 32'h0001_0000;
  localparam logic [AxilDataWidth-1:0] TimeTickReset = 32'd333;
  localparam logic [AxilDataWidth-1:0] IdlePeriodReset = 32'd256;

  // Register fields
  localparam int unsigned CtrlMissTrapBit = 0;
  localparam int unsigned CtrlMissCodeLsb = 8;
  localparam int unsigned CtrlClearBit = 31;
  localparam int unsigned PerrLogValidBit = 31;

  // Counters, in the order of the count array
  localparam int unsigned CntPerr = 0;
  localparam int unsigned CntLookup = 1;
  localparam int unsigned CntFwd = 2;
  localparam int unsigned CntDrop = 3;
  localparam int unsigned CntTrap = 4;
  localparam int unsigned CntBackup = 5;
  localparam int unsigned CntReason = 6;
  localparam int unsigned CntCmd = CntReason + ReasonCounts;
  localparam int unsigned CntCmdErr = CntCmd + 1;
  localparam int unsigned CntDropBeat = CntCmd + 2;
  localparam int unsigned Counters = CntCmd + 3;

  localparam logic [IndexWidth-1:0] CountIndex[Counters] = '{
      IdxPerrCount,
      IdxLookupCount,
      IdxFwdCount,
      IdxDropCount,
      IdxTrapCount,
      IdxBackupCount,
      IdxReasonCount + IndexWidth'(0),
      IdxReasonCount + IndexWidth'(1),
      IdxReasonCount + IndexWidth'(2),
      IdxReasonCount + IndexWidth'(3),
      IdxReasonCount + IndexWidth'(4),
      IdxReasonCount + IndexWidth'(5),
      IdxReasonCount + IndexWidth'(6),
      IdxReasonCount + IndexWidth'(7),
      IdxCmdCount,
      IdxCmdErrCount,
      IdxDropBeatCount
  };

  typedef struct packed {
    logic                    lookup;
    logic                    forward;
    logic                    drop;
    logic                    trap;
    logic                    backup;
    logic [ReasonCounts-1:0] reason;
    logic                    completion;
    logic                    completion_error;
    logic                    drop_beat;
    logic [PerrIncWidth-1:0] perr_count;
    gbl_perr_t               perr_first;
  } regs_event_t;

  // AXI handshakes
  logic                             aw_accept;
  logic                             w_accept;
  logic                             ar_accept;
  logic                             b_accept;
  logic                             r_accept;

  // Write channel
  logic                             aw_full_q;
  logic         [   IndexWidth-1:0] aw_index_q;
  logic                             w_full_q;
  logic         [AxilDataWidth-1:0] w_data_q;
  logic         [  StrobeWidth-1:0] w_strb_q;
  logic         [AxilDataWidth-1:0] write_mask;
  logic                             write_fire;
  logic                             write_mapped;
  logic                             bvalid_q;
  logic         [              1:0] bresp_q;

  // Read channel
  logic                             ar_full_q;
  logic         [   IndexWidth-1:0] ar_index_q;
  logic         [AxilDataWidth-1:0] read_data;
  logic                             read_mapped;
  logic                             rvalid_q;
  logic         [AxilDataWidth-1:0] rdata_q;
  logic         [              1:0] rresp_q;

  // Writable registers
  logic                             ctrl_we;
  logic                             scrub_interval_we;
  logic                             time_tick_we;
  logic                             idle_period_we;
  logic                             aging_interval_we;
  logic                             int_status_we;
  logic                             int_enable_we;
  logic                             ctrl_miss_trap_q;
  logic         [MissCodeWidth-1:0] ctrl_miss_code_q;
  logic                             counter_clear;
  logic         [AxilDataWidth-1:0] scrub_interval_q;
  logic         [AxilDataWidth-1:0] time_tick_q;
  logic         [AxilDataWidth-1:0] idle_period_q;
  logic         [AxilDataWidth-1:0] aging_interval_q;

  // Activity time
  logic         [AxilDataWidth-1:0] tick_remaining_q;
  logic         [AxilDataWidth-1:0] time_tick_written;
  logic                             tick_run;
  logic                             tick_due;
  logic         [ ActTimeWidth-1:0] act_time_q;

  // Events and counters
  gbl_cpl_hdr_t                     cpl_header;
  logic         [  PerrSources-1:0] perr_valid;
  regs_event_t                      event_d;
  regs_event_t                      event_q;
  logic         [ PerrIncWidth-1:0] count_inc         [Counters];
  logic         [   CountWidth-1:0] count_value       [Counters];
  gbl_perr_t                        perr_log_q;

  // Interrupt
  logic         [     IrqCount-1:0] int_set;
  logic         [     IrqCount-1:0] int_clear;
  logic         [     IrqCount-1:0] int_status_q;
  logic         [     IrqCount-1:0] int_enable_q;
  logic                             irq_q;

  logic                             unused_inputs;

  function automatic logic reg_mapped(input logic [IndexWidth-1:0] index);
    return index inside {IdxId, IdxVersion, IdxVrfs, IdxPorts, IdxNexthops, IdxUgroups,
                         IdxOgroups, IdxCtrl, IdxStatus, IdxScrubInterval, IdxTimeTick,
                         IdxTime, IdxIdlePeriod, IdxAgingInterval, IdxIntStatus,
                         IdxIntEnable, IdxPerrCount, IdxPerrLog, IdxPerrAddr,
                         [IdxLookupCount : IdxBackupCount],
                         [IdxReasonCount : IdxReasonCount + IndexWidth'(ReasonCounts - 1)],
                         [IdxCmdCount : IdxDropBeatCount], IdxAgingUnbalanced, IdxRouteLeak} ||
        ((index >= IdxPoolBase) && (index < IdxPoolEnd) && (index[1:0] != 2'd3));
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite handshakes
  // ---------------------------------------------------------------------------

  // The reset comes from the top's synchronizer flop, so the readies are still
  // driven by flops only, and they rise in the clock the block leaves reset
  assign s_axil_awready_o = rst_ni && !aw_full_q;
  assign s_axil_wready_o = rst_ni && !w_full_q;
  assign s_axil_arready_o = rst_ni && !ar_full_q && !rvalid_q;

  assign aw_accept = s_axil_awvalid_i && s_axil_awready_o;
  assign w_accept = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_accept = s_axil_arvalid_i && s_axil_arready_o;
  assign b_accept = bvalid_q && s_axil_bready_i;
  assign r_accept = rvalid_q && s_axil_rready_i;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  // Address holding register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
    end else if (aw_accept || write_fire) begin
      aw_full_q <= aw_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_index_q <= '0;
    end else if (aw_accept) begin
      aw_index_q <= s_axil_awaddr_i[AxilAddrWidth-1:2];
    end
  end

  // Data holding register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_full_q <= 1'b0;
    end else if (w_accept || write_fire) begin
      w_full_q <= w_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_accept) begin
      w_data_q <= s_axil_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_strb_q <= '0;
    end else if (w_accept) begin
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // Write and response
  assign write_fire   = aw_full_q && w_full_q && !bvalid_q;
  assign write_mapped = reg_mapped(aw_index_q);

  always_comb begin
    for (int lane = 0; lane < StrobeWidth; lane++) begin
      write_mask[lane*8+:8] = {8{w_strb_q[lane]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
    end else if (write_fire || b_accept) begin
      bvalid_q <= write_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bresp_q <= AxiRespOkay;
    end else if (write_fire) begin
      bresp_q <= write_mapped ? AxiRespOkay : AxiRespSlvErr;
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
    end else begin
      ar_full_q <= ar_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_index_q <= '0;
    end else if (ar_accept) begin
      ar_index_q <= s_axil_araddr_i[AxilAddrWidth-1:2];
    end
  end

  // Read data select
  always_comb begin
    read_data = '0;
    unique case (ar_index_q)
      IdxId:              read_data = BlockId;
      IdxVersion:         read_data = BlockVersion;
      IdxVrfs:            read_data = AxilDataWidth'(VrfCount);
      IdxPorts:           read_data = AxilDataWidth'(PortCount);
      IdxNexthops:        read_data = AxilDataWidth'(NexthopCount);
      IdxUgroups:         read_data = AxilDataWidth'(UnderlayGroups);
      IdxOgroups:         read_data = AxilDataWidth'(OverlayGroups);
      IdxCtrl: begin
        read_data[CtrlMissTrapBit] = ctrl_miss_trap_q;
        read_data[CtrlMissCodeLsb+:MissCodeWidth] = ctrl_miss_code_q;
      end
      IdxStatus:          read_data[0] = init_done_i;
      IdxScrubInterval:   read_data = scrub_interval_q;
      IdxTimeTick:        read_data = time_tick_q;
      IdxTime:            read_data[ActTimeWidth-1:0] = act_time_q;
      IdxIdlePeriod:      read_data = idle_period_q;
      IdxAgingInterval:   read_data = aging_interval_q;
      IdxIntStatus:       read_data[IrqCount-1:0] = int_status_q;
      IdxIntEnable:       read_data[IrqCount-1:0] = int_enable_q;
      IdxPerrLog: begin
        read_data[PerrLogValidBit]  = perr_log_q.valid;
        read_data[TableIdWidth-1:0] = perr_log_q.table_id;
      end
      IdxPerrAddr:        read_data[MntAddrWidth-1:0] = perr_log_q.addr;
      IdxAgingUnbalanced: read_data = unbalanced_i;
      IdxRouteLeak:       read_data = route_leak_i;
      default: begin
        // Pool usage, four words a pool
        for (int p = 0; p < PoolCount; p++) begin
          if (ar_index_q == IdxPoolBase + IndexWidth'(4 * p)) begin
            read_data = AxilDataWidth'(pool_stat_i[p].allocated);
          end
          if (ar_index_q == IdxPoolBase + IndexWidth'(4 * p + 1)) begin
            read_data = AxilDataWidth'(pool_stat_i[p].free);
          end
          if (ar_index_q == IdxPoolBase + IndexWidth'(4 * p + 2)) begin
            read_data = AxilDataWidth'(pool_stat_i[p].leaked);
          end
        end
        for (int c = 0; c < Counters; c++) begin
          if (ar_index_q == CountIndex[c]) begin
            read_data = count_value[c];
          end
        end
      end
    endcase
  end

  assign read_mapped = reg_mapped(ar_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
    end else if (ar_full_q || r_accept) begin
      rvalid_q <= ar_full_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      rresp_q <= AxiRespOkay;
    end else if (ar_full_q) begin
      rdata_q <= read_data;
      rresp_q <= read_mapped ? AxiRespOkay : AxiRespSlvErr;
    end
  end

  assign s_axil_rvalid_o   = rvalid_q;
  assign s_axil_rdata_o    = rdata_q;
  assign s_axil_rresp_o    = rresp_q;

  // ---------------------------------------------------------------------------
  // Writable registers
  // ---------------------------------------------------------------------------

  assign ctrl_we           = write_fire && (aw_index_q == IdxCtrl);
  assign scrub_interval_we = write_fire && (aw_index_q == IdxScrubInterval);
  assign time_tick_we      = write_fire && (aw_index_q == IdxTimeTick);
  assign idle_period_we    = write_fire && (aw_index_q == IdxIdlePeriod);
  assign aging_interval_we = write_fire && (aw_index_q == IdxAgingInterval);
  assign int_status_we     = write_fire && (aw_index_q == IdxIntStatus);
  assign int_enable_we     = write_fire && (aw_index_q == IdxIntEnable);

  // CTRL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_miss_trap_q <= 1'b0;
    end else if (ctrl_we && w_strb_q[CtrlMissTrapBit/8]) begin
      ctrl_miss_trap_q <= w_data_q[CtrlMissTrapBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_miss_code_q <= '0;
    end else if (ctrl_we && w_strb_q[CtrlMissCodeLsb/8]) begin
      ctrl_miss_code_q <= w_data_q[CtrlMissCodeLsb+:MissCodeWidth];
    end
  end

  assign counter_clear = ctrl_we && w_strb_q[CtrlClearBit/8] && w_data_q[CtrlClearBit];

  // Interval and period registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_interval_q <= '0;
    end else if (scrub_interval_we) begin
      scrub_interval_q <= (scrub_interval_q & ~write_mask) | (w_data_q & write_mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_tick_q <= TimeTickReset;
    end else if (time_tick_we) begin
      time_tick_q <= time_tick_written;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_period_q <= IdlePeriodReset;
    end else if (idle_period_we) begin
      idle_period_q <= (idle_period_q & ~write_mask) | (w_data_q & write_mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aging_interval_q <= '0;
    end else if (aging_interval_we) begin
      aging_interval_q <= (aging_interval_q & ~write_mask) | (w_data_q & write_mask);
    end
  end

  assign miss_trap_o = ctrl_miss_trap_q;
  assign miss_code_o = ctrl_miss_code_q;

  // The scrubber takes 16 bits, so a longer interval saturates rather than
  // wrapping to zero, which would stop it
  assign scrub_interval_o = (scrub_interval_q[AxilDataWidth-1:ScrubPortWidth] != '0) ?
      '1 : scrub_interval_q[ScrubPortWidth-1:0];

  // ---------------------------------------------------------------------------
  // Activity time
  // ---------------------------------------------------------------------------

  // A write of TIME_TICK restarts the count, so the new period holds from the write
  assign tick_run = (time_tick_q != '0);
  assign tick_due = tick_run && (tick_remaining_q == '0);
  assign time_tick_written = (time_tick_q & ~write_mask) | (w_data_q & write_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_remaining_q <= TimeTickReset - 1'b1;
    end else if (time_tick_we) begin
      tick_remaining_q <= time_tick_written - 1'b1;
    end else if (tick_run) begin
      tick_remaining_q <= tick_due ? time_tick_q - 1'b1 : tick_remaining_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_time_q <= '0;
    end else if (tick_due) begin
      act_time_q <= act_time_q + 1'b1;
    end
  end

  assign act_time_o = act_time_q;

  // The idle period saturates at the activity time's range
  assign idle_period_o = (idle_period_q[AxilDataWidth-1:ActTimeWidth] != '0) ?
      '1 : idle_period_q[ActTimeWidth-1:0];
  assign aging_interval_o = aging_interval_q;

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------

  assign cpl_header = gbl_cpl_hdr_t'(cpl_data_i);

  always_comb begin
    event_d                  = '0;
    event_d.lookup           = lk_admit_i;
    event_d.forward          = res_fire_i && (res_data_i.action == ActForward);
    event_d.drop             = res_fire_i && (res_data_i.action == ActDrop);
    event_d.trap             = res_fire_i && (res_data_i.action == ActTrap);
    event_d.backup           = event_d.forward && res_data_i.backup;
    event_d.completion       = cpl_fire_i && cpl_first_i;
    event_d.completion_error = event_d.completion && (cpl_header.status != StOk);
    event_d.drop_beat        = drop_beat_i;

    for (int r = 0; r < ReasonCounts; r++) begin
      event_d.reason[r] = res_fire_i && (res_data_i.reason == gbl_reason_e'(r));
    end

    // Lowest-indexed source wins the log
    for (int s = PerrSources - 1; s >= 0; s--) begin
      perr_valid[s] = perr_i[s].valid;
      if (perr_i[s].valid) begin
        event_d.perr_first = perr_i[s];
      end
    end
    event_d.perr_count = PerrIncWidth'($countones(perr_valid));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and parity log
  // ---------------------------------------------------------------------------

  always_comb begin
    count_inc[CntPerr]     = event_q.perr_count;
    count_inc[CntLookup]   = PerrIncWidth'(event_q.lookup);
    count_inc[CntFwd]      = PerrIncWidth'(event_q.forward);
    count_inc[CntDrop]     = PerrIncWidth'(event_q.drop);
    count_inc[CntTrap]     = PerrIncWidth'(event_q.trap);
    count_inc[CntBackup]   = PerrIncWidth'(event_q.backup);
    count_inc[CntCmd]      = PerrIncWidth'(event_q.completion);
    count_inc[CntCmdErr]   = PerrIncWidth'(event_q.completion_error);
    count_inc[CntDropBeat] = PerrIncWidth'(event_q.drop_beat);
    for (int r = 0; r < ReasonCounts; r++) begin
      count_inc[CntReason+r] = PerrIncWidth'(event_q.reason[r]);
    end
  end

  // A clear restarts each counter from the event held in the capture stage, so
  // no event is lost around a clear.
  for (genvar c = 0; c < Counters; c++) begin : g_count
    logic [CountWidth-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (counter_clear || (count_inc[c] != '0)) begin
        count_q <= (counter_clear ? '0 : count_q) + CountWidth'(count_inc[c]);
      end
    end

    assign count_value[c] = count_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_log_q <= '0;
    end else if (counter_clear || (!perr_log_q.valid && event_q.perr_first.valid)) begin
      perr_log_q <= event_q.perr_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  assign int_set[IrqTrap] = event_q.trap;
  assign int_set[IrqCmdError] = event_q.completion_error;
  assign int_set[IrqParity] = event_q.perr_first.valid;
  assign int_clear = int_status_we ? (w_data_q[IrqCount-1:0] & write_mask[IrqCount-1:0]) : '0;

  // A set wins over a clear in the same clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
    end else if (int_status_we || (int_set != '0)) begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_enable_q <= '0;
    end else if (int_enable_we) begin
      int_enable_q <= (int_enable_q & ~write_mask[IrqCount-1:0])
                    | (w_data_q[IrqCount-1:0] & write_mask[IrqCount-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq_o = irq_q;

  // AxPROT, the low address bits and most result and completion fields are not used
  assign unused_inputs = ^{
    s_axil_awprot_i,
    s_axil_arprot_i,
    s_axil_awaddr_i[1:0],
    s_axil_araddr_i[1:0],
    res_data_i,
    cpl_header
  };

endmodule
