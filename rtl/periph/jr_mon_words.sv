// Monitor word sequencer

module jr_mon_words
  import jr_pkg::*;
#(
    parameter  int unsigned NUM_CORE_COLS = 2,
    parameter  int unsigned NUM_ENTRIES   = DefaultNumEntries,
    localparam int unsigned NumBins       = NUM_ENTRIES + 1,
    localparam int unsigned BinWidth      = $clog2(NumBins),
    localparam int unsigned CounterWidth  = 32,
    localparam int unsigned NumCounters   = 6,
    localparam int unsigned WordWidth     = NumCounters * CounterWidth
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cfg_words_enable_i,
    input  logic                         pass_words_slot_i,
    input  logic                         pass_words_refresh_i,
    input  logic                         pass_words_commit_i,
    output logic      [CoreColWidth-1:0] words_counters_column_o,
    input  logic      [   WordWidth-1:0] counters_words_word_i,
    output logic      [    BinWidth-1:0] words_hist_bin_o,
    input  logic      [CounterWidth-1:0] hist_words_value_i,
    output logic                         mon_out_svc_valid_o,
    output svc_word_t                    mon_out_svc_o,
    input  logic                         out_mon_svc_ready_i
);

  localparam logic [MonIndexWidth-1:0] BinIndexBase = 16'h8000;
  localparam logic [CoreColWidth-1:0] LastColumn = CoreColWidth'(NUM_CORE_COLS - 1);
  localparam logic [BinWidth-1:0] LastBin = BinWidth'(NumBins - 1);
  localparam logic [2:0] LastCounter = 3'(NumCounters - 1);

  // Position in the sequence: a column counter or a histogram bin
  typedef struct packed {
    logic                    bin_turn;
    logic [CoreColWidth-1:0] column;
    logic [2:0]              counter;
    logic [BinWidth-1:0]     bin;
  } position_t;

  position_t                                      next_q;
  position_t                                      next_d;
  position_t                                      shown_q;
  position_t                                      read_position;
  position_t                                      word_position;
  logic                                           taken;
  logic                                           load;
  logic                                           loaded_q;
  logic                                           refresh_read;
  logic                                           refresh;
  logic                                           next_enable;
  logic                                           valid_q;
  logic      [CounterWidth-1:0]                   slot_value_q;
  logic      [CounterWidth-1:0]                   value_q;
  logic      [CounterWidth-1:0]                   refresh_value_q;
  logic      [CounterWidth-1:0]                   refresh_value;
  logic      [CounterWidth-1:0]                   read_value;
  logic      [ NumCounters-1:0][CounterWidth-1:0] column_counters;

  assign taken = valid_q && out_mon_svc_ready_i;

  // Offer at most one word per BC, at the read slot
  assign load = pass_words_slot_i && cfg_words_enable_i && (!valid_q || taken);

  // Refresh a waiting word in the last cycle of the BC, so that a slot in phase 0 already
  // carries the counts of the BC before. The register port holds the counter read then, so a
  // counter is read one cycle earlier, and a bin in that cycle.
  assign refresh_read = pass_words_refresh_i && valid_q && !shown_q.bin_turn;

  // A word taken in the commit cycle is refreshed too, which nothing sees once it has left.
  // This keeps the late ready of the output unit off the value register.
  assign refresh = pass_words_commit_i && valid_q;

  // Step through every counter of every column, then every bin
  always_comb begin
    next_d = next_q;
    if (!next_q.bin_turn) begin
      if (next_q.counter != LastCounter) begin
        next_d.counter = next_q.counter + 1'b1;
      end else if (next_q.column != LastColumn) begin
        next_d.counter = '0;
        next_d.column  = next_q.column + 1'b1;
      end else begin
        next_d.counter  = '0;
        next_d.column   = '0;
        next_d.bin_turn = 1'b1;
      end
    end else if (next_q.bin != LastBin) begin
      next_d.bin = next_q.bin + 1'b1;
    end else begin
      next_d.bin      = '0;
      next_d.bin_turn = 1'b0;
    end
  end

  // Settle a load in the cycle after its slot. The ready of the output unit arrives late in the
  // slot cycle, so that cycle only records whether a word was loaded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= load;
    end
  end

  // Restart at column 0 while disabled
  assign next_enable = loaded_q || !cfg_words_enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (next_enable) begin
      next_q <= cfg_words_enable_i ? next_d : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= '0;
    end else if (loaded_q) begin
      shown_q <= next_q;
    end
  end

  // Read the next word in every read slot, and the waiting one otherwise
  assign read_position = pass_words_slot_i ? next_q : shown_q;
  assign words_counters_column_o = read_position.column;
  assign words_hist_bin_o = read_position.bin;
  assign column_counters = counters_words_word_i;
  always_comb begin
    read_value = hist_words_value_i;
    if (!read_position.bin_turn) begin
      read_value = '0;
      for (int unsigned counter = 0; counter < NumCounters; counter++) begin
        if (read_position.counter == 3'(counter)) begin
          read_value = column_counters[counter];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load || taken) begin
      valid_q <= load;
    end
  end

  // Keep the slot read whether or not the word is loaded
  always_ff @(posedge clk_i) begin
    if (pass_words_slot_i) begin
      slot_value_q <= read_value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refresh_read) begin
      refresh_value_q <= read_value;
    end
  end

  assign refresh_value = shown_q.bin_turn ? read_value : refresh_value_q;

  always_ff @(posedge clk_i) begin
    if (loaded_q) begin
      value_q <= slot_value_q;
    end else if (refresh) begin
      value_q <= refresh_value;
    end
  end

  // Show a loaded word from the slot registers until its position and value have settled
  assign word_position = loaded_q ? next_q : shown_q;

  assign mon_out_svc_valid_o = valid_q;
  assign mon_out_svc_o.kind = SVC_MONITOR;
  assign mon_out_svc_o.index = word_position.bin_turn
      ? BinIndexBase | MonIndexWidth'(word_position.bin)
      : MonIndexWidth'({word_position.column, word_position.counter});
  assign mon_out_svc_o.value = loaded_q ? slot_value_q : value_q;

endmodule
