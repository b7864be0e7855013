`include "sco_assert.svh"

module sco_regs_props
  import sco_pkg::*;
  import sco_regs_pkg::*;
#(
    parameter int unsigned AGE_W = $clog2(SNAP_READ_LATENCY + 2)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // bus
    input logic                          psel_i,
    input logic                          pwrite_i,
    input addr_t                         paddr_i,
    input data_t                         pwdata_i,
    input logic                          pready_i,
    input logic                          pslverr_i,
    // core side
    input ctrl_t                         ctrl_i,
    input core_status_t                  status_i,
    input logic         [NUM_FAULTS-1:0] fault_clear_i,
    input sw_req_t                       sw_req_i,
    input logic                          sw_taken_i,
    input logic                          sw_cancel_i,
    input shadow_wr_t                    shadow_wr_i,
    input tbl_req_t                      tbl_req_i,
    input logic                          tbl_ready_i,
    input logic                          spare_clear_i,
    input logic                          verify_start_i,
    input hist_start_t                   hist_capture_i,
    input hist_req_t                     hist_req_i,
    input stats_req_t                    snap_req_i,
    input logic                          snap_gnt_i,
    // internal state, for the induction
    input logic                          apb_busy_i,
    input logic                          apb_waiting_i,
    input logic                          port_waiting_i,
    input logic                          port_sent_i,
    input logic         [     AGE_W-1:0] port_age_i,
    input port_e                         port_kind_i,
    input port_e                         port_sent_kind_i,
    input bank_e                         coef_bank_i,
    input logic         [           2:0] carried_i
);

  // core answers: a verify pass holds the table port, the snapshot port grants within the bound
  localparam int unsigned TABLE_HOLD = NUM_PAIRS + 3;
  localparam int unsigned SNAP_GRANT = 4093;

  // wait states of the interface
  localparam int unsigned READ_WAIT = SNAP_READ_LATENCY + 1;
  localparam int unsigned SPARE_WRITE_MAX = NUM_PAIRS + 8;
  localparam int unsigned SPARE_READ_MAX = NUM_PAIRS + 10;
  localparam int unsigned HIST_READ_MAX = 4;
  localparam int unsigned SNAP_READ_MAX = 4096;
  localparam int unsigned WAIT_W = $clog2(SNAP_READ_MAX + 2);

  // requests in the order of the register file's carried bits
  localparam int unsigned REQ_MAP = 2;
  localparam int unsigned REQ_COMMIT = 1;
  localparam int unsigned REQ_SPARE = 0;

  typedef logic [WAIT_W-1:0] wait_t;

  // adaptation runs
  logic running;

  assign running = ctrl_i.adapt_en && !(|ctrl_i.bypass) && !status_i.frozen;

  // bus model: an access is taken when none is in progress
  logic take;
  logic busy_q;

  assign take = psel_i && !busy_q;

  // solver-owned resources
  logic shadow_sel_q;
  logic owned;

  always_comb begin
    case (paddr_i)
      ADDR_COEF_OFFSET, ADDR_COEF_GAIN, ADDR_COEF_SKEW: owned = shadow_sel_q;
      ADDR_SPARE_WDATA, ADDR_SPARE_RDATA, ADDR_HIST_DATA: owned = 1'b1;
      ADDR_SPARE_CMD: owned = pwrite_i && pwdata_i[2:0] != '0;
      ADDR_HIST_CTRL: owned = pwrite_i && pwdata_i[0];
      default: owned = 1'b0;
    endcase
  end

  // wait states allowed for the access presented
  function automatic wait_t wait_min(input port_e kind);
    return kind == PORT_SPARE_WRITE ? wait_t'(1) : wait_t'(READ_WAIT);
  endfunction

  function automatic wait_t wait_max(input port_e kind);
    case (kind)
      PORT_SPARE_WRITE: return wait_t'(SPARE_WRITE_MAX);
      PORT_SPARE_READ:  return wait_t'(SPARE_READ_MAX);
      PORT_HIST_READ:   return wait_t'(HIST_READ_MAX);
      default:          return wait_t'(SNAP_READ_MAX);
    endcase
  endfunction

  function automatic wait_t grant_limit(input port_e kind);
    case (kind)
      PORT_SPARE_WRITE, PORT_SPARE_READ: return wait_t'(TABLE_HOLD);
      PORT_HIST_READ:                    return '0;
      default:                           return wait_t'(SNAP_GRANT);
    endcase
  endfunction

  logic  port_access;
  port_e port_kind;

  always_comb begin
    port_access = 1'b1;
    port_kind   = PORT_SNAP_READ;
    if (pwrite_i && paddr_i == ADDR_SPARE_WDATA) begin
      port_kind = PORT_SPARE_WRITE;
    end else if (!pwrite_i && paddr_i == ADDR_SPARE_RDATA) begin
      port_kind = PORT_SPARE_READ;
    end else if (!pwrite_i && paddr_i == ADDR_HIST_DATA) begin
      port_kind = PORT_HIST_READ;
    end else if (pwrite_i || paddr_i != ADDR_SNAP_LO) begin
      port_access = 1'b0;
    end
  end

  // access in progress
  logic refused_q;
  wait_t min_q;
  wait_t max_q;
  wait_t waits_q;
  logic coef_sel_q;
  logic coef_sel_shadow_q;
  logic [2:0] setter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q            <= 1'b0;
      refused_q         <= 1'b0;
      min_q             <= '0;
      max_q             <= '0;
      waits_q           <= '0;
      coef_sel_q        <= 1'b0;
      coef_sel_shadow_q <= 1'b0;
      setter_q          <= '0;
      shadow_sel_q      <= 1'b1;
    end else begin
      refused_q  <= take && owned && running;
      coef_sel_q <= 1'b0;
      setter_q   <= '0;

      if (take) begin
        busy_q               <= 1'b1;
        min_q                <= port_access ? wait_min(port_kind) : '0;
        max_q                <= port_access ? wait_max(port_kind) : '0;
        waits_q              <= '0;
        coef_sel_q           <= pwrite_i && paddr_i == ADDR_COEF_SEL;
        coef_sel_shadow_q    <= pwdata_i[9:8] == 2'(BANK_SHADOW);
        setter_q[REQ_MAP]    <= pwrite_i && paddr_i == ADDR_MAP_APPLY && pwdata_i[0];
        setter_q[REQ_COMMIT] <= pwrite_i && paddr_i == ADDR_CMD && pwdata_i[0];
        setter_q[REQ_SPARE]  <= pwrite_i && paddr_i == ADDR_SPARE_CMD && pwdata_i[2];
      end else if (pready_i) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        waits_q <= waits_q + 1'b1;
      end

      if (pready_i && !pslverr_i && coef_sel_q) begin
        shadow_sel_q <= coef_sel_shadow_q;
      end
    end
  end

  // software requests: accepted writes less the tokens and cancellations that took them
  logic [2:0]      request;
  logic [2:0]      accepted;
  logic [2:0]      clear;
  logic [2:0][1:0] pending;
  logic [2:0][1:0] pending_q;
  logic [2:0]      carried_q;

  assign request  = {sw_req_i.map_apply, sw_req_i.commit, sw_req_i.spare_commit};
  assign accepted = (pready_i && !pslverr_i) ? setter_q : '0;

  always_comb begin
    for (int unsigned r = 0; r < 3; r++) begin
      pending[r] = pending_q[r] + 2'(accepted[r]);
      clear[r]   = (sw_taken_i && carried_q[r]) || (sw_cancel_i && r != REQ_MAP);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      carried_q <= '0;
    end else begin
      for (int unsigned r = 0; r < 3; r++) begin
        carried_q[r] <= pending[r] != '0;
        pending_q[r] <= (clear[r] && pending[r] != '0) ? pending[r] - 1'b1 : pending[r];
      end
    end
  end

  // core side state of the cycle before
  logic  frozen_q;
  logic  fault_clear_q;
  logic  taken_q;
  wait_t table_stall_q;
  wait_t snap_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q      <= 1'b0;
      fault_clear_q <= 1'b0;
      taken_q       <= 1'b0;
      table_stall_q <= '0;
      snap_stall_q  <= '0;
    end else begin
      frozen_q      <= status_i.frozen;
      fault_clear_q <= fault_clear_i != '0;
      taken_q       <= sw_taken_i;
      table_stall_q <= (tbl_req_i.valid && !tbl_ready_i) ? table_stall_q + 1'b1 : '0;
      snap_stall_q  <= (snap_req_i.valid && !snap_gnt_i) ? snap_stall_q + 1'b1 : '0;
    end
  end

  // rules of the core side, assumed by the proof
  logic core_running;
  logic core_thaw;
  logic core_token_gap;
  logic core_table_ready;
  logic core_snap_grant;

  assign core_running = status_i.running == running;
  assign core_thaw = !frozen_q || status_i.frozen || fault_clear_q;
  assign core_token_gap = !(sw_taken_i && taken_q);
  assign core_table_ready = !(tbl_req_i.valid && !tbl_ready_i && table_stall_q >= wait_t'(TABLE_HOLD));
  assign core_snap_grant  = !(snap_req_i.valid && !snap_gnt_i && snap_stall_q >= wait_t'(SNAP_GRANT));

  // ownership
  logic owned_quiet;
  logic owned_refused;

  assign owned_quiet = !(running && (shadow_wr_i.valid || tbl_req_i.valid || verify_start_i
      || spare_clear_i || hist_capture_i.valid || hist_req_i.valid));
  assign owned_refused = !refused_q || (pready_i && pslverr_i);

  // requests
  logic [2:0] request_single;
  logic [2:0] request_held;

  always_comb begin
    for (int unsigned r = 0; r < 3; r++) begin
      request_single[r] = pending[r] <= 2'd1;
      request_held[r]   = request[r] == (pending[r] != '0);
    end
  end

  // wait states
  logic wait_within;
  logic wait_at_least;

  assign wait_within   = !(busy_q && !pready_i && waits_q >= max_q);
  assign wait_at_least = !(busy_q && pready_i && !pslverr_i && waits_q < min_q);

  // invariants of the access in progress
  port_e held_kind;
  logic  bus_matches;
  logic  port_matches;
  logic  stall_matches;
  logic  sent_matches;
  logic  state_matches;

  assign held_kind = port_waiting_i ? port_kind_i : port_sent_kind_i;

  assign bus_matches = busy_q == apb_busy_i && !(apb_waiting_i && pready_i)
      && (!busy_q || apb_waiting_i || pready_i) && (!fault_clear_q || pready_i)
      && (setter_q == '0 || pready_i) && (!coef_sel_q || pready_i)
      && (busy_q || !pready_i) && (!refused_q || busy_q);

  // bounds of the kind held by the port sequencer
  logic  spare_waiting;
  logic  snap_waiting;
  wait_t held_min;
  wait_t held_max;
  wait_t waiting_limit;
  wait_t sent_limit;
  logic  age_legal;

  assign spare_waiting = port_waiting_i
      && (port_kind_i == PORT_SPARE_WRITE || port_kind_i == PORT_SPARE_READ);
  assign snap_waiting = port_waiting_i && port_kind_i == PORT_SNAP_READ;
  assign held_min = wait_min(held_kind);
  assign held_max = wait_max(held_kind);
  assign waiting_limit = grant_limit(port_kind_i);
  assign sent_limit = grant_limit(port_sent_kind_i);
  assign age_legal = port_age_i != '0 && 32'(port_age_i) <= READ_WAIT
      && (port_sent_kind_i != PORT_SPARE_WRITE || port_age_i == AGE_W'(1));

  assign port_matches = apb_waiting_i == (port_waiting_i || port_sent_i)
      && !(port_waiting_i && port_sent_i)
      && (!apb_waiting_i || (min_q == held_min && max_q == held_max))
      && (!port_waiting_i || port_kind_i != PORT_HIST_READ) && (!port_sent_i || age_legal);

  assign stall_matches = table_stall_q == (spare_waiting ? waits_q + 1'b1 : '0)
      && snap_stall_q == (snap_waiting ? waits_q + 1'b1 : '0)
      && (!port_waiting_i || waits_q < waiting_limit);

  assign sent_matches = !port_sent_i || (32'(waits_q) + 1 >= 32'(port_age_i)
      && 32'(waits_q) + 1 <= 32'(port_age_i) + 32'(sent_limit));

  assign state_matches = carried_q == carried_i
      && ((coef_sel_q && !pslverr_i) || shadow_sel_q == (coef_bank_i == BANK_SHADOW));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (core_running);
      assume (core_thaw);
      assume (core_token_gap);
      assume (core_table_ready);
      assume (core_snap_grant);

      assert (owned_quiet);
      assert (owned_refused);
      assert (request_single == '1);
      assert (request_held == '1);
      assert (wait_within);
      assert (wait_at_least);

      assert (bus_matches);
      assert (port_matches);
      assert (stall_matches);
      assert (sent_matches);
      assert (state_matches);

      cover (refused_q && pready_i && pslverr_i);
      cover (sw_taken_i && carried_q[REQ_COMMIT]);
      cover (sw_cancel_i && pending[REQ_SPARE] != '0);
      cover (sw_taken_i && carried_q[REQ_MAP]);
      cover (pready_i && !pslverr_i && max_q == wait_t'(SPARE_READ_MAX) && waits_q > wait_t'(TABLE_HOLD));
    end
  end
`endif

  // the rules of the core side hold at the top level
  `SCO_ASSERT(core_running_a, core_running)
  `SCO_ASSERT(core_thaw_a, core_thaw)
  `SCO_ASSERT(core_token_gap_a, core_token_gap)
  `SCO_ASSERT(core_table_ready_a, core_table_ready)
  `SCO_ASSERT(core_snap_grant_a, core_snap_grant)

  `SCO_ASSERT(owned_quiet_a, owned_quiet)
  `SCO_ASSERT(owned_refused_a, owned_refused)
  `SCO_ASSERT(request_single_a, request_single == '1)
  `SCO_ASSERT(request_held_a, request_held == '1)
  `SCO_ASSERT(wait_within_a, wait_within)
  `SCO_ASSERT(wait_at_least_a, wait_at_least)

  `SCO_ASSERT(bus_matches_a, bus_matches)
  `SCO_ASSERT(port_matches_a, port_matches)
  `SCO_ASSERT(stall_matches_a, stall_matches)
  `SCO_ASSERT(sent_matches_a, sent_matches)
  `SCO_ASSERT(state_matches_a, state_matches)

  `SCO_COVER(owned_refused_c, refused_q)
  `SCO_COVER(request_taken_c, sw_taken_i && carried_q != '0)
  `SCO_COVER(request_cancelled_c, sw_cancel_i && pending[REQ_COMMIT] != '0)
  `SCO_COVER(table_stall_c, table_stall_q == wait_t'(TABLE_HOLD))

endmodule

// a misspelt port of the bound unit must not become an implicit net
`default_nettype none

bind sco_regs sco_regs_props u_regs_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .psel_i          (psel_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pready_i        (pready_o),
    .pslverr_i       (pslverr_o),
    .ctrl_i          (ctrl_o),
    .status_i        (status_i),
    .fault_clear_i   (fault_clear_o),
    .sw_req_i        (sw_req_o),
    .sw_taken_i      (sw_taken_i),
    .sw_cancel_i     (sw_cancel_i),
    .shadow_wr_i     (shadow_wr_o),
    .tbl_req_i       (tbl_req_o),
    .tbl_ready_i     (tbl_ready_i),
    .spare_clear_i   (spare_clear_o),
    .verify_start_i  (verify_start_o),
    .hist_capture_i  (hist_capture_o),
    .hist_req_i      (hist_req_o),
    .snap_req_i      (snap_req_o),
    .snap_gnt_i      (snap_gnt_i),
    .apb_busy_i      (u_apb.busy_q),
    .apb_waiting_i   (u_apb.waiting_q),
    .port_waiting_i  (u_ports.waiting_q),
    .port_sent_i     (u_ports.sent_q),
    .port_age_i      (u_ports.age_q),
    .port_kind_i     (u_ports.kind_q),
    .port_sent_kind_i(u_ports.sent_kind_q),
    .coef_bank_i     (u_file.coef_bank_q),
    .carried_i       (u_file.u_requests.carried_q)
);

`default_nettype wire
