// Per-column hit and loss counters

module jr_mon_counters
  import jr_pkg::*;
  import jr_evb_pkg::LossReportWidth;
#(
    parameter  int unsigned NUM_CORE_COLS = 2,
    localparam int unsigned CounterWidth  = 32,
    localparam int unsigned NumCounters   = 6,
    localparam int unsigned WordWidth     = NumCounters * CounterWidth
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              pass_read_i,
    input  logic        [                2:0] pass_address_i,
    input  logic                              pass_clear_i,
    input  col_report_t [  NUM_CORE_COLS-1:0] capture_counters_report_i,
    input  logic                              evb_counters_valid_i,
    input  logic        [   CoreColWidth-1:0] evb_counters_column_i,
    input  logic                              evb_counters_truncated_i,
    input  logic        [LossReportWidth-1:0] evb_counters_count_i,
    input  logic        [   CoreColWidth-1:0] read_counters_column_i,
    output logic        [      WordWidth-1:0] counters_read_word_o
);

  localparam int unsigned ColsPerBank = 8;
  localparam int unsigned NumBanks = (NUM_CORE_COLS + ColsPerBank - 1) / ColsPerBank;
  localparam int unsigned BankSelectWidth = CoreColWidth - 3;
  localparam int unsigned NumLossCauses = 2;
  localparam int unsigned PendWidth = $clog2(PhasesPerBc * ((1 << LossReportWidth) - 1) + 1);

  typedef logic [PendWidth-1:0] pend_t;

  // Losses reported by the event builder since the column was last folded in
  pend_t [NUM_CORE_COLS-1:0][NumLossCauses-1:0] pend_q;
  pend_t [NUM_CORE_COLS-1:0][NumLossCauses-1:0] pend_d;
  logic  [NUM_CORE_COLS-1:0][NumLossCauses-1:0] pend_enable;
  pend_t                                        pend_sum;
  logic                                         loss_cause_index;

  logic  [     NumBanks-1:0][    WordWidth-1:0] bank_read_word;

  // Check that the pending losses of a column fit its increment
  if (PendWidth > ColSumWidth) begin : g_pend_width_check
    $error(
        "jr_mon_counters holds %0d-bit pending losses in %0d-bit increments", PendWidth, ColSumWidth
    );
  end

  // Count up the evb losses of one column and cause per cycle
  assign loss_cause_index = evb_counters_truncated_i;
  always_comb begin
    pend_sum = '0;
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      if (evb_counters_column_i == CoreColWidth'(column)) begin
        pend_sum = pend_q[column][loss_cause_index];
      end
    end
    pend_sum = pend_sum + PendWidth'(evb_counters_count_i);
  end

  always_comb begin
    for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
      for (int unsigned cause = 0; cause < NumLossCauses; cause++) begin
        logic loss_hit;
        logic fold;
        loss_hit = evb_counters_valid_i && (evb_counters_column_i == CoreColWidth'(column))
            && (loss_cause_index == cause[0]);
        fold = pass_read_i && (pass_address_i == column[2:0]);
        pend_enable[column][cause] = loss_hit || fold;
        if (!loss_hit) begin
          pend_d[column][cause] = '0;
        end else if (fold) begin
          pend_d[column][cause] = PendWidth'(evb_counters_count_i);
        end else begin
          pend_d[column][cause] = pend_sum;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
        for (int unsigned cause = 0; cause < NumLossCauses; cause++) begin
          if (pend_enable[column][cause]) begin
            pend_q[column][cause] <= pend_d[column][cause];
          end
        end
      end
    end
  end

  // Banks of eight columns, each updated once per pass
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam int unsigned Remaining = NUM_CORE_COLS - bank * ColsPerBank;
    localparam int unsigned BankDepth = Remaining < ColsPerBank ? Remaining : ColsPerBank;
    localparam int unsigned AddressWidth = $clog2(BankDepth > 1 ? BankDepth : 2);

    int unsigned                                       local_address;
    logic        [ AddressWidth-1:0]                   ram_read_address;
    logic        [    WordWidth-1:0]                   ram_read_word;
    logic                                              column_valid;
    col_report_t                                       report;
    pend_t       [NumLossCauses-1:0]                   pend;

    logic                                              update_valid_s1_q;
    logic        [ AddressWidth-1:0]                   update_address_s1_q;
    logic        [  NumCounters-1:0][CounterWidth-1:0] update_old_s1_q;
    logic        [  NumCounters-1:0][ ColSumWidth-1:0] update_increment_s1_q;
    logic        [  NumCounters-1:0][ ColSumWidth-1:0] update_increment;

    logic                                              update_valid_s2_q;
    logic        [ AddressWidth-1:0]                   update_address_s2_q;
    logic        [  NumCounters-1:0][CounterWidth-1:0] update_word_s2_q;
    logic        [  NumCounters-1:0][CounterWidth-1:0] update_word;

    // Read the column of the pass, or the requested one between passes
    assign column_valid = pass_read_i && (32'(pass_address_i) < BankDepth);
    always_comb begin
      local_address = pass_read_i ? 32'(pass_address_i) : 32'(read_counters_column_i[2:0]);
      ram_read_address = (local_address < BankDepth) ? AddressWidth'(local_address) : '0;
    end

    // Pick the increments of the column
    always_comb begin
      report = '0;
      pend   = '0;
      for (int unsigned index = 0; index < BankDepth; index++) begin
        if (32'(pass_address_i) == index) begin
          report = capture_counters_report_i[bank*ColsPerBank+index];
          pend   = pend_q[bank*ColsPerBank+index];
        end
      end
    end

    assign update_increment[0] = report.hits_written;
    assign update_increment[1] = report.lost_staging;
    assign update_increment[2] = report.lost_buffer;
    assign update_increment[3] = report.lost_refused;
    assign update_increment[4] = ColSumWidth'(pend[0]);
    assign update_increment[5] = ColSumWidth'(pend[1]);

    // Stage 1: old value and increments
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        update_valid_s1_q <= 1'b0;
      end else begin
        update_valid_s1_q <= column_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (column_valid) begin
        update_address_s1_q   <= ram_read_address;
        update_old_s1_q       <= pass_clear_i ? '0 : ram_read_word;
        update_increment_s1_q <= update_increment;
      end
    end

    // Stage 2: add
    always_comb begin
      for (int unsigned counter = 0; counter < NumCounters; counter++) begin
        update_word[counter] = update_old_s1_q[counter]
            + CounterWidth'(update_increment_s1_q[counter]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        update_valid_s2_q <= 1'b0;
      end else begin
        update_valid_s2_q <= update_valid_s1_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (update_valid_s1_q) begin
        update_address_s2_q <= update_address_s1_q;
        update_word_s2_q    <= update_word;
      end
    end

    // Stage 3: write back
    jr_ram_1r1w #(
        .Width(WordWidth),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i          (clk_i),
        .write_enable_i (update_valid_s2_q),
        .write_address_i(update_address_s2_q),
        .write_data_i   (update_word_s2_q),
        .read_address_i (ram_read_address),
        .read_data_o    (ram_read_word)
    );

    // Forward the word written in this cycle, which the refresh read of the last pass column needs
    assign bank_read_word[bank] =
        (update_valid_s2_q && (update_address_s2_q == ram_read_address)) ? update_word_s2_q
        : ram_read_word;
  end

  // Select the bank of the requested column
  if (NumBanks > 1) begin : g_select
    logic [BankSelectWidth-1:0] bank_select;
    assign bank_select = read_counters_column_i[CoreColWidth-1:3];
    always_comb begin
      counters_read_word_o = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (bank_select == BankSelectWidth'(bank)) begin
          counters_read_word_o = bank_read_word[bank];
        end
      end
    end
  end else begin : g_single
    logic column_unused_bank;
    assign column_unused_bank   = ^read_counters_column_i[CoreColWidth-1:3];
    assign counters_read_word_o = bank_read_word[0];
  end

endmodule
