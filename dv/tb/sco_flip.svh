  localparam int unsigned RAM_BIT_W = $clog2(2 * ENTRY_W);

  // one generate branch per table, because the RAM path needs constant indices
  event                 flip_event;
  int unsigned          flip_table;
  logic [PAIR_W-1:0]    flip_address;
  logic [RAM_BIT_W-1:0] flip_bit;

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : gen_flip
    always @(flip_event) begin
      if (flip_table == table_index) begin
        `SCO_LUTPOOL.gen_table[table_index].u_ram.flip(flip_address, flip_bit);
      end
    end
  end

  // the flip lines of this cycle, one time step each
  task automatic flip_bits(sco_command flips[$]);
    foreach (flips[index]) begin
      flip_table = flips[index].table_index;
      flip_address = PAIR_W'(flips[index].entry >> 1);
      flip_bit = RAM_BIT_W'((flips[index].entry & 1) * ENTRY_W + flips[index].bit_index);
      ->flip_event;
      #1;
    end
  endtask
