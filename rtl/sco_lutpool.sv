`include "sco_assert.svh"

module sco_lutpool
  import sco_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  code_frame_t                      frame_i,
    input  tblmap_t                          tblmap_i,
    input  logic                             bypass_i,
    output fine_frame_t                      frame_o,
    output logic          [NUM_CHANNELS-1:0] parity_chan_o,
    input  tbl_req_t                         tbl_req_i,
    output logic                             tbl_ready_o,
    output tbl_rsp_t                         tbl_rsp_o,
    output logic                             tbl_refused_o,
    input  logic                             spare_lock_i,
    input  logic                             spare_clear_i,
    input  logic                             verify_start_i,
    output spare_status_t                    spare_status_o
);

  localparam int unsigned WORD_W = 2 * ENTRY_W;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [NUM_SETS-1:0] set_mask_t;

  function automatic set_mask_t set_mask(set_t set);
    set_mask_t mask;
    for (int unsigned s = 0; s < NUM_SETS; s++) begin
      mask[s] = (set == set_t'(s));
    end
    return mask;
  endfunction

  // M + 1 sets that together cover all M + 1 set masks form a permutation
  function automatic logic map_is_permutation(set_t spare, set_t [NUM_CHANNELS-1:0] set_of);
    set_mask_t seen;
    seen = set_mask(spare);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      seen = seen | set_mask(set_of[c]);
    end
    return &seen;
  endfunction

  function automatic fine_t to_fine(code_t code, delta_t delta);
    logic signed [CODE_WIDTH-1:0] centered;
    centered = $signed({~code[CODE_WIDTH-1], code[CODE_WIDTH-2:0]});
    return (fine_t'(centered) <<< FRAC_BITS) + fine_t'(delta);
  endfunction

  // active generation
  tblmap_t active_q;
  logic    bypass_q;
  tblmap_t frame_map;
  logic    frame_bypass;
  logic    spare_change;

  assign frame_map    = frame_i.ctl.token ? tblmap_i : active_q;
  assign frame_bypass = frame_i.ctl.token ? bypass_i : bypass_q;
  assign spare_change = frame_i.ctl.token && (tblmap_i.spare != active_q.spare);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= tblmap_reset();
      bypass_q <= 1'b0;
    end else if (frame_i.ctl.token) begin
      active_q <= tblmap_i;
      bypass_q <= bypass_i;
    end
  end

  // set of every lane
  // the spare is masked out of every channel, so no lane reads a table that the port can write,
  // even under an illegal map
  set_mask_t [NUM_CHANNELS-1:0] chan_sets;
  set_mask_t                    frame_spare;
  set_t      [   NUM_LANES-1:0] lane_set;
  set_mask_t [   NUM_LANES-1:0] lane_sets;
  logic      [   NUM_LANES-1:0] lane_use;

  always_comb begin
    frame_spare = set_mask(frame_map.spare);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      chan_sets[c] = set_mask(frame_map.set_of[c]) & ~frame_spare;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_set[l]  = frame_map.set_of[frame_i.ctl.chan[l]];
      lane_sets[l] = chan_sets[frame_i.ctl.chan[l]];
      lane_use[l]  = |(lane_sets[l] & frame_map.valid) && !frame_bypass;
    end
  end

  // address crossbar
  logic  [NUM_TABLES-1:0][NUM_CHANNELS-1:0] table_match;
  logic  [NUM_TABLES-1:0]                   table_read_d;
  logic  [NUM_TABLES-1:0]                   table_read_q;
  pair_t [NUM_TABLES-1:0]                   table_pair_d;
  pair_t [NUM_TABLES-1:0]                   table_pair_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SETS; s++) begin
      for (int unsigned k = 0; k < LANES_PER_CHANNEL; k++) begin
        table_match[s*LANES_PER_CHANNEL+k]  = '0;
        table_read_d[s*LANES_PER_CHANNEL+k] = 1'b0;
        table_pair_d[s*LANES_PER_CHANNEL+k] = '0;
        for (int unsigned j = 0; j < NUM_CHANNELS; j++) begin
          table_match[s*LANES_PER_CHANNEL+k][j] = lane_sets[k*NUM_CHANNELS+j][s];
          if (lane_sets[k*NUM_CHANNELS+j][s]) begin
            table_read_d[s*LANES_PER_CHANNEL+k] = table_read_d[s*LANES_PER_CHANNEL+k]
                || lane_use[k*NUM_CHANNELS+j];
            table_pair_d[s*LANES_PER_CHANNEL+k] = table_pair_d[s*LANES_PER_CHANNEL+k]
                | frame_i.code[k*NUM_CHANNELS+j][CODE_WIDTH-1:1];
          end
        end
      end
    end
  end

  frame_ctl_t                 addr_ctl_q;
  code_t      [NUM_LANES-1:0] addr_code_q;
  set_t       [NUM_LANES-1:0] addr_set_q;
  logic       [NUM_LANES-1:0] addr_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_ctl_q   <= '0;
      table_read_q <= '0;
    end else begin
      addr_ctl_q   <= frame_i.ctl;
      table_read_q <= table_read_d;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_code_q  <= frame_i.code;
    addr_set_q   <= lane_set;
    addr_use_q   <= lane_use;
    table_pair_q <= table_pair_d;
  end

  // table read
  // the port follows the spare of the frame in this stage, so the switch at a token never meets a
  // lane read
  set_mask_t                         spare_sets;
  set_mask_t                         channel_sets;
  set_mask_t                         port_write_sets;
  logic      [LANES_PER_CHANNEL-1:0] port_copies;
  pair_t                             port_pair;
  word_t     [         NUM_SETS-1:0] port_data;
  logic      [       NUM_TABLES-1:0] table_channel;
  logic      [       NUM_TABLES-1:0] table_enable;
  logic      [       NUM_TABLES-1:0] table_write;
  pair_t     [       NUM_TABLES-1:0] table_pair;
  word_t     [       NUM_TABLES-1:0] table_data;
  word_t     [       NUM_TABLES-1:0] table_rdata;

  always_comb begin
    spare_sets   = set_mask(active_q.spare);
    channel_sets = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      channel_sets = channel_sets | set_mask(active_q.set_of[c]);
    end
    for (int unsigned s = 0; s < NUM_SETS; s++) begin
      for (int unsigned k = 0; k < LANES_PER_CHANNEL; k++) begin
        table_channel[s*LANES_PER_CHANNEL+k] = channel_sets[s];
        table_enable[s*LANES_PER_CHANNEL+k]  = table_read_q[s*LANES_PER_CHANNEL+k]
            || (spare_sets[s] && port_copies[k]) || port_write_sets[s];
        table_write[s*LANES_PER_CHANNEL+k] = port_write_sets[s];
        table_pair[s*LANES_PER_CHANNEL+k]    = spare_sets[s] ? port_pair
            : table_pair_q[s*LANES_PER_CHANNEL+k];
        table_data[s*LANES_PER_CHANNEL+k] = port_data[s];
      end
    end
  end

  for (genvar t = 0; t < NUM_TABLES; t++) begin : gen_table
    sco_ram_1p #(
        .DEPTH(NUM_PAIRS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (table_enable[t]),
        .we_i   (table_write[t]),
        .addr_i (table_pair[t]),
        .wdata_i(table_data[t]),
        .rdata_o(table_rdata[t])
    );
  end

  frame_ctl_t                 read_ctl_q;
  code_t      [NUM_LANES-1:0] read_code_q;
  set_mask_t  [NUM_LANES-1:0] read_sets_d;
  set_mask_t  [NUM_LANES-1:0] read_sets_q;
  logic       [NUM_LANES-1:0] read_use_q;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      read_sets_d[l] = set_mask(addr_set_q[l]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ctl_q <= '0;
    end else begin
      read_ctl_q <= addr_ctl_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_code_q <= addr_code_q;
    read_sets_q <= read_sets_d;
    read_use_q  <= addr_use_q;
  end

  // data crossbar and parity check
  word_t      [NUM_LANES-1:0] lane_word;
  entry_t     [NUM_LANES-1:0] lane_entry;
  logic       [NUM_LANES-1:0] lane_error;
  delta_t     [NUM_LANES-1:0] data_delta_d;
  frame_ctl_t                 data_ctl_d;

  always_comb begin
    data_ctl_d = read_ctl_q;
    for (int unsigned k = 0; k < LANES_PER_CHANNEL; k++) begin
      for (int unsigned j = 0; j < NUM_CHANNELS; j++) begin
        lane_word[k*NUM_CHANNELS+j] = '0;
        for (int unsigned s = 0; s < NUM_SETS; s++) begin
          lane_word[k*NUM_CHANNELS+j] = lane_word[k*NUM_CHANNELS+j]
              | (table_rdata[s*LANES_PER_CHANNEL+k] & {WORD_W{read_sets_q[k*NUM_CHANNELS+j][s]}});
        end
      end
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_entry[l] = read_code_q[l][0] ? lane_word[l][WORD_W-1:ENTRY_W]
          : lane_word[l][ENTRY_W-1:0];
      lane_error[l] = read_use_q[l] && (lane_entry[l].parity != entry_parity(lane_entry[l].delta));
      data_delta_d[l] = '0;
      if (read_use_q[l] && !lane_error[l]) begin
        data_delta_d[l] = lane_entry[l].delta;
      end
      data_ctl_d.parity_error[l] = read_ctl_q.valid && lane_error[l];
    end
  end

  frame_ctl_t                 data_ctl_q;
  code_t      [NUM_LANES-1:0] data_code_q;
  delta_t     [NUM_LANES-1:0] data_delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ctl_q <= '0;
    end else begin
      data_ctl_q <= data_ctl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_code_q  <= read_code_q;
    data_delta_q <= data_delta_d;
  end

  // add delta
  fine_t      [   NUM_LANES-1:0] out_fine_d;
  logic       [NUM_CHANNELS-1:0] parity_chan_d;
  frame_ctl_t                    out_ctl_q;
  fine_t      [   NUM_LANES-1:0] out_fine_q;
  logic       [NUM_CHANNELS-1:0] parity_chan_q;

  always_comb begin
    parity_chan_d = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      out_fine_d[l] = to_fine(data_code_q[l], data_delta_q[l]);
      if (data_ctl_q.parity_error[l]) begin
        parity_chan_d[data_ctl_q.chan[l]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ctl_q     <= '0;
      parity_chan_q <= '0;
    end else begin
      out_ctl_q     <= data_ctl_q;
      parity_chan_q <= parity_chan_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_fine_q <= out_fine_d;
  end

  assign frame_o.ctl   = out_ctl_q;
  assign frame_o.fine  = out_fine_q;
  assign parity_chan_o = parity_chan_q;

  // spare set port and verify pass
  sco_lutpool_spare u_spare (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tbl_req_i     (tbl_req_i),
      .tbl_ready_o   (tbl_ready_o),
      .tbl_rsp_o     (tbl_rsp_o),
      .tbl_refused_o (tbl_refused_o),
      .spare_lock_i  (spare_lock_i),
      .spare_clear_i (spare_clear_i),
      .verify_start_i(verify_start_i),
      .spare_status_o(spare_status_o),
      .spare_change_i(spare_change),
      .spare_sets_i  (spare_sets),
      .copies_o      (port_copies),
      .write_sets_o  (port_write_sets),
      .pair_o        (port_pair),
      .data_o        (port_data),
      .table_data_i  (table_rdata)
  );

  // assertions
  logic read_taken;
  logic write_taken;

  assign read_taken = tbl_req_i.valid && tbl_ready_o && !tbl_req_i.write;
  assign write_taken = tbl_req_i.valid && tbl_ready_o && tbl_req_i.write && !spare_lock_i;

  `SCO_ASSERT(pending_map_legal, !frame_i.ctl.token || map_is_permutation(tblmap_i.spare,
                                                                          tblmap_i.set_of))
  `SCO_ASSERT(active_map_permutation, map_is_permutation(active_q.spare, active_q.set_of))
  `SCO_ASSERT(table_read_not_written, (table_write & table_read_q) == '0)
  `SCO_ASSERT(only_spare_written, (table_write & table_channel) == '0)
  `SCO_ASSERT(commit_not_written, !(spare_change && write_taken))
  `SCO_ASSERT(read_two_cycles, tbl_rsp_o.valid == ($past(read_taken, 2) && $past(rst_ni)))
  `SCO_ASSERT_KNOWN(frame_valid_known, frame_o.ctl.valid)
  `SCO_ASSERT_KNOWN(frame_token_known, frame_o.ctl.token)
  `SCO_ASSERT_KNOWN(frame_parity_known, frame_o.ctl.parity_error)
  `SCO_ASSERT_KNOWN(parity_chan_known, parity_chan_o)

  `SCO_COVER(spare_moved, spare_change)
  `SCO_COVER(parity_flagged, |parity_chan_o)

  for (genvar t = 0; t < NUM_TABLES; t++) begin : gen_reader
    `SCO_ASSERT(one_reader, !frame_i.ctl.valid || $onehot0(table_match[t]))
  end

`ifdef FORMAL
  always_comb begin
    assert (map_is_permutation(active_q.spare, active_q.set_of));
    assert ((table_write & table_read_q) == '0);
    assert ((table_write & table_channel) == '0);
  end
`endif

endmodule
