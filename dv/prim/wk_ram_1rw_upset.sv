module wk_ram_1rw_upset
  import wk_prim_pkg::*;
#(
    parameter int WORDS = 512,
    parameter int WIDTH = 72
) ();

  int   flip_word;
  int   flip_bit;
  int   flip_hits;
  event flip_event;
  logic peek_value;
  event peek_event;

  // Flips one stored bit of the logical word, wherever the tiling placed it.
  task automatic flip(input int word, input int bit_index);
    flip_word = word;
    flip_bit  = bit_index;
    flip_hits = 0;
    ->flip_event;
    #0;
    if (flip_hits != 1) begin
      $error("wk_ram_1rw_upset: bit %0d of word %0d hit %0d cells", bit_index, word, flip_hits);
    end
  endtask

  // reads one stored bit, to see whether a correction was written back
  task automatic peek(input int word, input int bit_index, output logic value);
    flip_word = word;
    flip_bit  = bit_index;
    flip_hits = 0;
    ->peek_event;
    #0;
    if (flip_hits != 1) begin
      $error("wk_ram_1rw_upset: bit %0d of word %0d read from %0d cells", bit_index, word, flip_hits);
    end
    value = peek_value;
  endtask

  if (WORDS * WIDTH <= FLOP_RAM_MAX_BITS) begin : g_flop_hook

    always @(flip_event) begin
      if (flip_word < WORDS && flip_bit < WIDTH) begin
        g_flop.mem[flip_word][flip_bit] = ~g_flop.mem[flip_word][flip_bit];
        flip_hits++;
      end
    end

    always @(peek_event) begin
      if (flip_word < WORDS && flip_bit < WIDTH) begin
        peek_value = g_flop.mem[flip_word][flip_bit];
        flip_hits++;
      end
    end

  end else begin : g_macro_hook

    localparam wk_ram_tiling_t TILING = ram_tiling(WORDS, WIDTH);
    localparam int GROUP_MACRO[2] = '{TILING.primary, TILING.tail};
    localparam int GROUP_COLUMNS[2] = '{TILING.primary_columns, TILING.tail_columns};
    localparam int GROUP_ROWS[2] = '{TILING.primary_rows, TILING.tail_rows};
    localparam int GROUP_BASE[2] = '{0, TILING.primary_columns * MACRO_WIDTH[TILING.primary]};
    localparam int GROUP_END[2] = '{(TILING.groups == 1) ? WIDTH : GROUP_BASE[1], WIDTH};

    for (genvar group = 0; group < TILING.groups; group++) begin : g_group
      localparam int MACRO_W = MACRO_WIDTH[GROUP_MACRO[group]];
      localparam int MACRO_D = MACRO_WORDS[GROUP_MACRO[group]];

      for (genvar row = 0; row < GROUP_ROWS[group]; row++) begin : g_row
        for (genvar column = 0; column < GROUP_COLUMNS[group]; column++) begin : g_column
          localparam int FIRST_WORD = row * MACRO_D;
          localparam int FIRST_BIT = GROUP_BASE[group] + column * MACRO_W;

          always @(flip_event) begin
            if (flip_word >= FIRST_WORD && flip_word < FIRST_WORD + MACRO_D && flip_word < WORDS
                && flip_bit >= FIRST_BIT && flip_bit < FIRST_BIT + MACRO_W
                && flip_bit < GROUP_END[group]) begin
              g_macro.g_group[group].g_row[row].g_column[column].u_macro.g_cell.u_cell
                  .mem[flip_word-FIRST_WORD][flip_bit-FIRST_BIT] =
                  ~g_macro.g_group[group].g_row[row].g_column[column].u_macro.g_cell.u_cell
                  .mem[flip_word-FIRST_WORD][flip_bit-FIRST_BIT];
              flip_hits++;
            end
          end

          always @(peek_event) begin
            if (flip_word >= FIRST_WORD && flip_word < FIRST_WORD + MACRO_D && flip_word < WORDS
                && flip_bit >= FIRST_BIT && flip_bit < FIRST_BIT + MACRO_W
                && flip_bit < GROUP_END[group]) begin
              peek_value = g_macro.g_group[group].g_row[row].g_column[column].u_macro.g_cell.u_cell
                  .mem[flip_word-FIRST_WORD][flip_bit-FIRST_BIT];
              flip_hits++;
            end
          end
        end
      end
    end

  end

endmodule
