`include "sco_assert.svh"

module sco_regs_file
  import sco_pkg::*;
  import sco_regs_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // access taken at the edge that ends this cycle
    input  logic                                            take_i,
    input  logic                                            write_i,
    input  addr_t                                           addr_i,
    input  data_t                                           wdata_i,
    input  logic          [  APB_DATA_W/8-1:0]              strb_i,
    output logic                                            error_o,
    output data_t                                           rdata_o,
    // accesses through a port of the core
    output logic                                            port_o,
    output port_e                                           port_kind_o,
    output tbl_req_t                                        tbl_req_o,
    output hist_req_t                                       hist_req_o,
    output logic                                            hist_upper_o,
    output stats_req_t                                      snap_req_o,
    input  data_t                                           snap_hi_i,
    // configuration and software requests
    output cal_cfg_t                                        cfg_o,
    output ctrl_t                                           ctrl_o,
    output sw_req_t                                         sw_req_o,
    input  logic                                            sw_taken_i,
    input  logic                                            sw_cancel_i,
    output logic                                            sw_commit_o,
    output logic                                            sw_spare_o,
    output shadow_wr_t                                      shadow_wr_o,
    // clears and starts
    output logic          [    NUM_FAULTS-1:0]              fault_clear_o,
    output logic          [  NUM_CHANNELS-1:0]              exclude_clear_o,
    output logic                                            overrange_clear_o,
    output logic                                            count_clear_o,
    output logic          [       NUM_IRQ-1:0]              irq_clear_o,
    output logic                                            irq_enable_write_o,
    output logic          [  NUM_CHANNELS-1:0]              parity_clear_o,
    output logic                                            log_pop_o,
    output logic                                            log_overflow_clear_o,
    output logic                                            spare_clear_o,
    output logic                                            verify_start_o,
    output hist_start_t                                     hist_capture_o,
    // core state
    input  core_status_t                                    status_i,
    input  generation_t                                     generation_i,
    input  coef_bank_t                                      shadow_i,
    input  coef_bank_t                                      active_i,
    input  coef_bank_t                                      lastgood_i,
    input  logic          [     NUM_LANES-1:0]              stuck_i,
    input  logic          [     NUM_LANES-1:0][COUNT_W-1:0] overrange_count_i,
    input  spare_status_t                                   spare_status_i,
    input  log_entry_t                                      log_head_i,
    input  logic          [   LOG_COUNT_W-1:0]              log_count_i,
    input  logic                                            log_overflow_i,
    input  hist_run_t                                       hist_run_i,
    input  logic                                            hist_busy_i,
    input  logic                                            table_busy_i,
    // event registers
    input  logic          [  NUM_COUNTERS-1:0][COUNT_W-1:0] count_i,
    input  logic          [       NUM_IRQ-1:0]              irq_raw_i,
    input  logic          [       NUM_IRQ-1:0]              irq_enable_i,
    input  logic          [  NUM_CHANNELS-1:0]              parity_i,
    input  logic                                            capture_busy_i,
    input  logic                                            run_table_loop_i,
    input  chan_t                                           run_chan_i,
    input  logic                                            run_abandoned_i,
    input  logic                                            run_done_i,
    input  logic                                            snap_full_valid_i,
    input  logic                                            snap_half_valid_i,
    input  logic          [WINDOW_INDEX_W-1:0]              snap_index_i
);

  localparam int unsigned CFG_INDEX_W = $clog2(NUM_CFG);
  localparam int unsigned OVR_INDEX_W = $clog2(NUM_OVR_REGS);
  localparam int unsigned COUNT_INDEX_W = $clog2(NUM_COUNTERS);
  localparam logic [SLOT_FIELD_W:0] CHAN_LIMIT = (SLOT_FIELD_W + 1)'(NUM_CHANNELS);
  localparam logic [3:0] COPY_LIMIT = 4'(LANES_PER_CHANNEL);
  localparam logic [3:0] RAM_MAX = 4'(LANES_PER_CHANNEL);
  localparam logic [3:0] STAT_MAX = 4'(STAT_FLAGS);

  // registers
  ctrl_t                                          ctrl_q;
  bank_e                                          coef_bank_q;
  chan_t                                          coef_chan_q;
  snap_e                                          snap_half_q;
  stat_e                                          snap_stat_q;
  chan_t                                          snap_slot_q;
  copy_t                                          spare_copy_q;
  logic      [      PAIR_W-1:0]                   spare_pair_q;
  chan_t                                          spare_chan_q;
  chan_t                                          hist_chan_q;
  hist_ram_t                                      hist_ram_q;
  code_t                                          hist_code_q;

  logic      [NUM_CHANNELS-1:0][SLOT_FIELD_W-1:0] map_q;
  logic                                           map_legal;
  sw_req_t                                        req_q;

  logic                                           accept;
  logic                                           wr;
  logic                                           rd;

  // state that refuses an access
  logic                                           running;
  logic                                           frozen;
  logic                                           locked;
  logic                                           commit_waiting;

  assign running        = status_i.running;
  assign frozen         = status_i.frozen;
  assign locked         = spare_status_i.locked;
  assign commit_waiting = req_q.commit || req_q.spare_commit;

  // address ranges and write fields
  logic                     cfg_hit;
  logic [  CFG_INDEX_W-1:0] cfg_index;
  logic                     count_hit;
  logic [COUNT_INDEX_W-1:0] count_index;
  logic                     ovr_hit;
  logic [  OVR_INDEX_W-1:0] ovr_index;
  logic [              1:0] field_bank;
  logic [              3:0] field_chan;
  logic [              3:0] field_cmd_chan;
  logic [              2:0] field_copy;
  logic [              3:0] field_ram;
  logic [              3:0] field_stat;
  logic [              1:0] spare_actions;

  // configuration in two address groups, one index space in the order of cal_cfg_t
  logic                     cfg_low_hit;
  logic                     cfg_high_hit;

  assign cfg_low_hit = addr_i >= ADDR_CFG_FIRST
      && addr_i < ADDR_CFG_FIRST + addr_t'(4 * NUM_CFG_LOW);
  assign cfg_high_hit = addr_i >= ADDR_CFG_HIGH_FIRST
      && addr_i < ADDR_CFG_HIGH_FIRST + addr_t'(4 * (NUM_CFG - NUM_CFG_LOW));
  assign cfg_hit = cfg_low_hit || cfg_high_hit;
  assign cfg_index = cfg_high_hit
      ? CFG_INDEX_W'(((addr_i - ADDR_CFG_HIGH_FIRST) >> 2) + addr_t'(NUM_CFG_LOW))
      : CFG_INDEX_W'((addr_i - ADDR_CFG_FIRST) >> 2);
  assign count_index = COUNT_INDEX_W'((addr_i - ADDR_COUNT_FIRST) >> 2);
  assign count_hit      = addr_i >= ADDR_COUNT_FIRST
      && addr_i < ADDR_COUNT_FIRST + addr_t'(4 * NUM_COUNTERS);
  assign ovr_index = OVR_INDEX_W'((addr_i - ADDR_OVR_FIRST) >> 2);
  assign ovr_hit = addr_i >= ADDR_OVR_FIRST && addr_i < ADDR_OVR_FIRST + addr_t'(4 * NUM_OVR_REGS);
  assign field_bank = wdata_i[9:8];
  assign field_chan = wdata_i[3:0];
  assign field_cmd_chan = wdata_i[11:8];
  assign field_copy = wdata_i[18:16];
  assign field_ram = wdata_i[19:16];
  assign field_stat = wdata_i[11:8];
  assign spare_actions = 2'(wdata_i[0]) + 2'(wdata_i[1]) + 2'(wdata_i[2]);

  // configuration registers
  data_t cfg_rdata;
  logic  cfg_legal;

  sco_regs_config u_config (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .index_i(cfg_index),
      .wdata_i(wdata_i),
      .write_i(wr && cfg_hit),
      .rdata_o(cfg_rdata),
      .legal_o(cfg_legal),
      .cfg_o  (cfg_o)
  );

  // selected coefficient entry
  coef_t coef_selected;

  always_comb begin
    case (coef_bank_q)
      BANK_ACTIVE:   coef_selected = active_i[coef_chan_q];
      BANK_LASTGOOD: coef_selected = lastgood_i[coef_chan_q];
      default:       coef_selected = shadow_i[coef_chan_q];
    endcase
  end

  // table valid bits by channel
  logic [NUM_CHANNELS-1:0] table_valid;

  always_comb begin
    table_valid = '0;
    for (int unsigned chan = 0; chan < NUM_CHANNELS; chan++) begin
      for (int unsigned set = 0; set < NUM_SETS; set++) begin
        if (generation_i.tblmap.set_of[chan] == set_t'(set)) begin
          table_valid[chan] = generation_i.tblmap.valid[set];
        end
      end
    end
  end

  // decode: read data, refusal and port of the access presented in this cycle
  logic  mapped;
  logic  read_only;
  logic  refused;
  data_t rdata;

  always_comb begin
    mapped      = 1'b1;
    read_only   = 1'b0;
    refused     = 1'b0;
    rdata       = '0;
    port_o      = 1'b0;
    port_kind_o = PORT_SPARE_WRITE;

    if (cfg_hit) begin
      rdata   = cfg_rdata;
      refused = write_i && !cfg_legal;
    end else if (count_hit) begin
      read_only = 1'b1;
      rdata     = count_i[count_index];
    end else if (ovr_hit) begin
      read_only = 1'b1;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (ovr_index == OVR_INDEX_W'(lane)) begin
          rdata = overrange_count_i[lane];
        end
      end
    end else begin
      case (addr_i)
        ADDR_ID: begin
          read_only = 1'b1;
          rdata     = ID_VALUE;
        end
        ADDR_VERSION: begin
          read_only = 1'b1;
          rdata     = {16'd0, VERSION_MAJOR, VERSION_MINOR};
        end
        ADDR_BUILD: begin
          read_only = 1'b1;
          rdata = {8'(DATAPATH_LATENCY), 8'(CODE_WIDTH), 8'(NUM_CHANNELS), 8'(NUM_LANES)};
        end
        ADDR_CTRL: begin
          rdata[0] = ctrl_q.adapt_en;
          rdata[4] = ctrl_q.bypass.lut;
          rdata[5] = ctrl_q.bypass.ogain;
          rdata[6] = ctrl_q.bypass.skew;
        end
        ADDR_CMD: begin
          rdata[0] = req_q.commit;
          refused  = write_i && wdata_i[0] && (running || frozen || status_i.check_pending
              || commit_waiting);
        end
        ADDR_STATUS: begin
          read_only   = 1'b1;
          rdata[14]   = generation_i.bypass.skew;
          rdata[13]   = generation_i.bypass.ogain;
          rdata[12]   = generation_i.bypass.lut;
          rdata[11]   = status_i.degraded;
          rdata[10:8] = status_i.phase;
          rdata[7]    = hist_busy_i || capture_busy_i;
          rdata[6]    = table_busy_i;
          rdata[5]    = status_i.solver_busy;
          rdata[4]    = status_i.token_flight;
          rdata[3]    = status_i.token_wait;
          rdata[2]    = status_i.check_pending;
          rdata[1]    = frozen;
          rdata[0]    = running;
        end
        ADDR_FAULT:      rdata[NUM_FAULTS-1:0] = status_i.fault;
        ADDR_EXCLUDE:    rdata[NUM_CHANNELS-1:0] = status_i.excluded;
        ADDR_STUCK: begin
          read_only            = 1'b1;
          rdata[NUM_LANES-1:0] = stuck_i;
        end
        ADDR_PARITY:     rdata[NUM_CHANNELS-1:0] = parity_i;
        ADDR_TABLE_VALID: begin
          read_only               = 1'b1;
          rdata[NUM_CHANNELS-1:0] = table_valid;
        end
        ADDR_IRQ_RAW:    rdata[NUM_IRQ-1:0] = irq_raw_i;
        ADDR_IRQ_ENABLE: rdata[NUM_IRQ-1:0] = irq_enable_i;
        ADDR_IRQ_STATUS: begin
          read_only          = 1'b1;
          rdata[NUM_IRQ-1:0] = irq_raw_i & irq_enable_i;
        end
        ADDR_MAP_SHADOW0, ADDR_MAP_SHADOW1: begin
          for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
            if (addr_i[2] == 1'(slot / SLOTS_PER_REG)) begin
              rdata[SLOT_FIELD_W*(slot%SLOTS_PER_REG)+:SLOT_FIELD_W] = map_q[slot];
            end
          end
        end
        ADDR_MAP_ACTIVE0, ADDR_MAP_ACTIVE1: begin
          read_only = 1'b1;
          for (int unsigned slot = 0; slot < NUM_CHANNELS; slot++) begin
            if (addr_i[2] == 1'(slot / SLOTS_PER_REG)) begin
              rdata[SLOT_FIELD_W*(slot%SLOTS_PER_REG)+:SLOT_FIELD_W] =
                  SLOT_FIELD_W'(generation_i.lanemap[slot]);
            end
          end
        end
        ADDR_MAP_APPLY:  refused = write_i && wdata_i[0] && (!map_legal || req_q.map_apply);
        ADDR_COEF_SEL: begin
          rdata[9:8] = coef_bank_q;
          rdata[3:0] = 4'(coef_chan_q);
          refused    = write_i && (field_bank == 2'd3 || {1'b0, field_chan} >= CHAN_LIMIT);
        end
        ADDR_COEF_OFFSET, ADDR_COEF_GAIN, ADDR_COEF_SKEW: begin
          case (addr_i)
            ADDR_COEF_OFFSET: rdata = data_t'($signed(coef_selected.offset));
            ADDR_COEF_GAIN:   rdata = data_t'(coef_selected.gain);
            default:          rdata = data_t'($signed(coef_selected.skew));
          endcase
          if (write_i) begin
            refused = coef_bank_q != BANK_SHADOW || running || req_q.commit;
          end else begin
            refused = coef_bank_q == BANK_SHADOW && running;
          end
        end
        ADDR_SNAP_SEL: begin
          rdata[12] = snap_half_q;
          rdata[11:8] = snap_stat_q;
          rdata[3:0] = 4'(snap_slot_q);
          refused     = write_i && (field_stat > STAT_MAX || (field_stat == STAT_MAX && wdata_i[12])
              || {1'b0, field_chan} >= CHAN_LIMIT);
        end
        ADDR_SNAP_LO: begin
          read_only   = 1'b1;
          port_o      = 1'b1;
          port_kind_o = PORT_SNAP_READ;
        end
        ADDR_SNAP_HI: begin
          read_only = 1'b1;
          rdata     = snap_hi_i;
        end
        ADDR_SNAP_WINDOW: begin
          read_only                 = 1'b1;
          rdata[31]                 = snap_full_valid_i;
          rdata[30]                 = snap_half_valid_i;
          rdata[WINDOW_INDEX_W-1:0] = snap_index_i;
        end
        ADDR_SPARE_ADDR: begin
          rdata[18:16]      = 3'(spare_copy_q);
          rdata[PAIR_W-1:0] = spare_pair_q;
          refused           = write_i && {1'b0, field_copy} >= COPY_LIMIT;
        end
        ADDR_SPARE_WDATA: begin
          refused     = running || (write_i && locked);
          port_o      = write_i;
          port_kind_o = PORT_SPARE_WRITE;
        end
        ADDR_SPARE_RDATA: begin
          read_only   = 1'b1;
          refused     = running || locked;
          port_o      = 1'b1;
          port_kind_o = PORT_SPARE_READ;
        end
        ADDR_SPARE_CMD: begin
          rdata[11:8] = 4'(spare_chan_q);
          rdata[2]    = req_q.spare_commit;
          if (write_i) begin
            refused = {1'b0, field_cmd_chan} >= CHAN_LIMIT || spare_actions > 2'd1
                || (wdata_i[2:0] != '0 && running)
                || (wdata_i[1:0] != '0 && locked)
                || (wdata_i[0] && spare_status_i.busy)
                || (wdata_i[2] && (frozen || !spare_status_i.verified || locked
                || status_i.check_pending || commit_waiting));
          end
        end
        ADDR_SPARE_STATUS: begin
          read_only   = 1'b1;
          rdata[10:8] = spare_status_i.result;
          rdata[4]    = spare_status_i.verified;
          rdata[3:2]  = spare_status_i.tag;
          rdata[1]    = spare_status_i.busy;
          rdata[0]    = locked;
        end
        ADDR_HIST_CTRL: begin
          rdata[11:8] = 4'(hist_chan_q);
          refused = write_i && ({1'b0, field_cmd_chan} >= CHAN_LIMIT
              || (wdata_i[0] && (running || capture_busy_i || hist_busy_i)));
        end
        ADDR_HIST_STATUS: begin
          read_only   = 1'b1;
          rdata[16]   = run_table_loop_i;
          rdata[11:8] = 4'(run_chan_i);
          rdata[2]    = run_abandoned_i;
          rdata[1]    = run_done_i;
          rdata[0]    = capture_busy_i;
        end
        ADDR_HIST_ADDR: begin
          rdata[19:16]          = 4'(hist_ram_q);
          rdata[CODE_WIDTH-1:0] = hist_code_q;
          refused               = write_i && field_ram > RAM_MAX;
        end
        ADDR_HIST_DATA: begin
          read_only   = 1'b1;
          refused     = running || capture_busy_i || hist_busy_i;
          port_o      = 1'b1;
          port_kind_o = PORT_HIST_READ;
        end
        ADDR_HIST_TOTAL: begin
          read_only = 1'b1;
          rdata     = hist_run_i.samples;
        end
        ADDR_HIST_RAIL_LOW: begin
          read_only = 1'b1;
          rdata     = hist_run_i.rail_low;
        end
        ADDR_HIST_RAIL_HIGH: begin
          read_only = 1'b1;
          rdata     = hist_run_i.rail_high;
        end
        ADDR_HIST_OVR: begin
          read_only = 1'b1;
          rdata     = hist_run_i.overrange;
        end
        ADDR_HIST_DISTINCT: begin
          read_only = 1'b1;
          rdata     = hist_run_i.distinct;
        end
        ADDR_LOG_HEAD: begin
          read_only                 = 1'b1;
          rdata[31]                 = log_count_i != '0;
          rdata[29:24]              = log_head_i.code;
          rdata[19:16]              = 4'(log_head_i.chan);
          rdata[WINDOW_INDEX_W-1:0] = log_head_i.window;
        end
        ADDR_LOG_STATUS: begin
          rdata[8]               = log_overflow_i;
          rdata[LOG_COUNT_W-1:0] = log_count_i;
        end
        ADDR_LOG_POP:    ;
        default:         mapped = 1'b0;
      endcase
    end
  end

  assign error_o = addr_i[1:0] != 2'b00 || !mapped || (write_i && (strb_i != '1 || read_only))
      || refused;
  assign rdata_o = rdata;

  // Clears, starts and shadow writes are decoded from the bus in the cycle before the edge that
  // takes the access, so the core acts at that very edge, on the state the checks saw.

  assign accept = take_i && !error_o;
  assign wr = accept && write_i;
  assign rd = accept && !write_i;

  function automatic logic wr_at(addr_t addr, logic write, addr_t target);
    return write && addr == target;
  endfunction

  assign fault_clear_o = wr_at(
      addr_i, wr, ADDR_FAULT
  ) ? wdata_i[NUM_FAULTS-1:0] : {NUM_FAULTS{wr_at(
      addr_i, wr, ADDR_CMD
  ) && wdata_i[1]}};
  assign count_clear_o = wr_at(addr_i, wr, ADDR_CMD) && wdata_i[2];
  assign overrange_clear_o = wr_at(addr_i, wr, ADDR_CMD) && wdata_i[3];
  assign exclude_clear_o = wr_at(addr_i, wr, ADDR_EXCLUDE) ? wdata_i[NUM_CHANNELS-1:0] : '0;
  assign parity_clear_o = wr_at(addr_i, wr, ADDR_PARITY) ? wdata_i[NUM_CHANNELS-1:0] : '0;
  assign irq_clear_o = wr_at(addr_i, wr, ADDR_IRQ_RAW) ? wdata_i[NUM_IRQ-1:0] : '0;
  assign irq_enable_write_o = wr_at(addr_i, wr, ADDR_IRQ_ENABLE);
  assign log_pop_o = wr_at(addr_i, wr, ADDR_LOG_POP) && wdata_i[0];
  assign log_overflow_clear_o = wr_at(addr_i, wr, ADDR_LOG_STATUS) && wdata_i[8];
  assign spare_clear_o = wr_at(addr_i, wr, ADDR_SPARE_CMD) && wdata_i[1];
  assign verify_start_o = wr_at(addr_i, wr, ADDR_SPARE_CMD) && wdata_i[0];

  always_comb begin
    hist_capture_o          = '0;
    hist_capture_o.valid    = wr_at(addr_i, wr, ADDR_HIST_CTRL) && wdata_i[0];
    hist_capture_o.capture  = 1'b1;
    hist_capture_o.chan     = chan_t'(field_cmd_chan);
    hist_capture_o.run_log2 = cfg_o.run_log2;
  end

  always_comb begin
    shadow_wr_o = '0;
    shadow_wr_o.valid = wr && (addr_i == ADDR_COEF_OFFSET || addr_i == ADDR_COEF_GAIN
        || addr_i == ADDR_COEF_SKEW);
    shadow_wr_o.kind  = addr_i == ADDR_COEF_OFFSET ? KIND_OFFSET
        : addr_i == ADDR_COEF_GAIN ? KIND_GAIN : KIND_SKEW;
    shadow_wr_o.chan = coef_chan_q;
    shadow_wr_o.value = wdata_i;
  end

  // port requests, issued with the access
  always_comb begin
    tbl_req_o         = '0;
    tbl_req_o.valid   = 1'b1;
    tbl_req_o.write   = addr_i == ADDR_SPARE_WDATA;
    tbl_req_o.writer  = WRITER_APB;
    tbl_req_o.copy    = spare_copy_q;
    tbl_req_o.pair    = spare_pair_q;
    tbl_req_o.data[1] = wdata_i[16+:ENTRY_W];
    tbl_req_o.data[0] = wdata_i[0+:ENTRY_W];

    hist_req_o        = '0;
    hist_req_o.valid  = 1'b1;
    hist_req_o.ram    = hist_ram_q;
    hist_req_o.pair   = hist_code_q[CODE_WIDTH-1:1];
    hist_upper_o      = hist_code_q[0];

    snap_req_o        = '0;
    snap_req_o.valid  = 1'b1;
    snap_req_o.snap   = snap_half_q;
    snap_req_o.slot   = snap_slot_q;
    snap_req_o.stat   = snap_stat_q;
  end

  // configuration and selects
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      coef_bank_q  <= BANK_SHADOW;
      coef_chan_q  <= '0;
      snap_half_q  <= SNAP_FULL;
      snap_stat_q  <= STAT_SUM;
      snap_slot_q  <= '0;
      spare_copy_q <= '0;
      spare_pair_q <= '0;
      spare_chan_q <= '0;
      hist_chan_q  <= '0;
      hist_ram_q   <= '0;
      hist_code_q  <= '0;
    end else begin
      if (wr) begin
        case (addr_i)
          ADDR_CTRL: begin
            ctrl_q.adapt_en     <= wdata_i[0];
            ctrl_q.bypass.lut   <= wdata_i[4];
            ctrl_q.bypass.ogain <= wdata_i[5];
            ctrl_q.bypass.skew  <= wdata_i[6];
          end
          ADDR_COEF_SEL: begin
            coef_bank_q <= bank_e'(field_bank);
            coef_chan_q <= chan_t'(field_chan);
          end
          ADDR_SNAP_SEL: begin
            snap_half_q <= snap_e'(wdata_i[12]);
            snap_stat_q <= stat_e'(field_stat);
            snap_slot_q <= chan_t'(field_chan);
          end
          ADDR_SPARE_ADDR: begin
            spare_copy_q <= copy_t'(field_copy);
            spare_pair_q <= wdata_i[PAIR_W-1:0];
          end
          ADDR_SPARE_CMD: spare_chan_q <= chan_t'(field_cmd_chan);
          ADDR_HIST_CTRL: hist_chan_q <= chan_t'(field_cmd_chan);
          ADDR_HIST_ADDR: begin
            hist_ram_q  <= hist_ram_t'(field_ram);
            hist_code_q <= wdata_i[CODE_WIDTH-1:0];
          end
          default: ;
        endcase
      end

      // auto increment, wrapping at the end of the table or histogram
      if (accept && (addr_i == ADDR_SPARE_WDATA && write_i || addr_i == ADDR_SPARE_RDATA && !write_i))
      begin
        spare_pair_q <= spare_pair_q + 1'b1;
      end
      if (rd && addr_i == ADDR_HIST_DATA) begin
        hist_code_q <= hist_code_q + 1'b1;
      end
    end
  end

  // lane map shadow and the requests that wait for a token
  logic take_map;
  logic take_commit;
  logic take_spare;

  assign take_map    = wr_at(addr_i, wr, ADDR_MAP_APPLY) && wdata_i[0];
  assign take_commit = wr_at(addr_i, wr, ADDR_CMD) && wdata_i[0];
  assign take_spare  = wr_at(addr_i, wr, ADDR_SPARE_CMD) && wdata_i[2];

  sco_regs_requests u_requests (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .map_write_i (wr && (addr_i == ADDR_MAP_SHADOW0 || addr_i == ADDR_MAP_SHADOW1)),
      .map_high_i  (addr_i[2]),
      .wdata_i     (wdata_i),
      .apply_i     (take_map),
      .commit_i    (take_commit),
      .spare_i     (take_spare),
      .spare_chan_i(chan_t'(field_cmd_chan)),
      .map_o       (map_q),
      .map_legal_o (map_legal),
      .sw_req_o    (req_q),
      .sw_taken_i  (sw_taken_i),
      .sw_cancel_i (sw_cancel_i),
      .sw_commit_o (sw_commit_o),
      .sw_spare_o  (sw_spare_o)
  );

  assign ctrl_o   = ctrl_q;
  assign sw_req_o = req_q;

  `SCO_ASSERT(commit_when_owned, take_commit || take_spare |-> !running && !frozen)
  `SCO_ASSERT_KNOWN(error_known, take_i ? error_o : 1'b0)
  `SCO_COVER(apply_refused, take_i && addr_i == ADDR_MAP_APPLY && write_i && refused)
  `SCO_COVER(shadow_write, shadow_wr_o.valid)

`ifndef SYNTHESIS
  // causes of PSLVERR
  logic range_checked;
  logic solver_owned;
  logic request_checked;

  assign range_checked = cfg_hit || addr_i inside {ADDR_COEF_SEL, ADDR_SNAP_SEL, ADDR_SPARE_ADDR,
      ADDR_HIST_ADDR};
  assign solver_owned = addr_i inside {ADDR_SPARE_WDATA, ADDR_SPARE_RDATA, ADDR_HIST_DATA}
      || (coef_bank_q == BANK_SHADOW && addr_i inside {ADDR_COEF_OFFSET, ADDR_COEF_GAIN,
      ADDR_COEF_SKEW}) || (write_i && addr_i == ADDR_SPARE_CMD && wdata_i[2:0] != '0)
      || (write_i && addr_i == ADDR_HIST_CTRL && wdata_i[0]);
  assign request_checked = addr_i inside {ADDR_CMD, ADDR_MAP_APPLY, ADDR_SPARE_WDATA,
      ADDR_SPARE_CMD, ADDR_HIST_CTRL};

  `SCO_COVER(error_address, take_i && (addr_i[1:0] != 2'b00 || !mapped))
  `SCO_COVER(error_strobe, take_i && write_i && mapped && strb_i != '1)
  `SCO_COVER(error_read_only, take_i && write_i && mapped && strb_i == '1 && read_only)
  `SCO_COVER(error_illegal, take_i && write_i && refused && range_checked)
  `SCO_COVER(error_owned, take_i && running && solver_owned)
  `SCO_COVER(error_refused, take_i && write_i && refused && !running && request_checked)
`endif

endmodule
