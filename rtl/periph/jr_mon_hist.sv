// Latency buffer fill histogram

module jr_mon_hist
  import jr_pkg::*;
#(
    parameter  int unsigned NUM_CORE_COLS  = 2,
    parameter  int unsigned NUM_ENTRIES    = DefaultNumEntries,
    localparam int unsigned OccupancyWidth = $clog2(NUM_ENTRIES + 1),
    localparam int unsigned NumBins        = NUM_ENTRIES + 1,
    localparam int unsigned BinWidth       = $clog2(NumBins),
    localparam int unsigned CounterWidth   = 32
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         pass_read_i,
    input  logic [              2:0]                     pass_address_i,
    input  logic                                         pass_clear_i,
    input  logic [NUM_CORE_COLS-1:0][OccupancyWidth-1:0] capture_hist_occupancy_i,
    input  logic [     BinWidth-1:0]                     read_hist_bin_i,
    output logic [ CounterWidth-1:0]                     hist_read_value_o
);

  // Spread the bins over enough banks to visit each once in eight pass cycles
  localparam int unsigned BinsPerPass = (NumBins + 7) / 8;
  localparam int unsigned BankShift = $clog2(BinsPerPass);
  localparam int unsigned NumBanks = 1 << BankShift;
  localparam int unsigned BankDepth = (NumBins + NumBanks - 1) / NumBanks;
  localparam int unsigned AddressWidth = $clog2(BankDepth > 1 ? BankDepth : 2);
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NUM_CORE_COLS + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountWidth = $clog2(GroupSize + 1);
  localparam int unsigned TotalWidth = $clog2(NUM_CORE_COLS + 1);

  logic [    NumBanks-1:0][CounterWidth-1:0] bank_read_value;
  logic [AddressWidth-1:0]                   read_address;

  assign read_address = AddressWidth'(32'(read_hist_bin_i) >> BankShift);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [ AddressWidth-1:0]                      ram_read_address;
    logic [ CounterWidth-1:0]                      ram_read_value;
    logic [     BinWidth-1:0]                      bin;
    logic                                          bin_valid;
    logic [NUM_CORE_COLS-1:0]                      bin_match;
    logic [    NumGroups-1:0][GroupCountWidth-1:0] group_count;

    logic                                          update_valid_s1_q;
    logic [ AddressWidth-1:0]                      update_address_s1_q;
    logic [ CounterWidth-1:0]                      update_old_s1_q;
    logic [    NumGroups-1:0][GroupCountWidth-1:0] update_group_s1_q;

    logic                                          update_valid_s2_q;
    logic [ AddressWidth-1:0]                      update_address_s2_q;
    logic [ CounterWidth-1:0]                      update_old_s2_q;
    logic [   TotalWidth-1:0]                      update_total_s2_q;
    logic [   TotalWidth-1:0]                      update_total;

    logic                                          update_valid_s3_q;
    logic [ AddressWidth-1:0]                      update_address_s3_q;
    logic [ CounterWidth-1:0]                      update_value_s3_q;

    // Bin of this bank in the current pass cycle
    assign bin = BinWidth'((32'(pass_address_i) << BankShift) + bank);
    assign bin_valid = pass_read_i && (32'(bin) < NumBins);

    // Park the read on word 0 in pass cycles beyond the bank
    always_comb begin
      ram_read_address = read_address;
      if (pass_read_i) begin
        ram_read_address = '0;
        if (32'(pass_address_i) < BankDepth) begin
          ram_read_address = AddressWidth'(32'(pass_address_i));
        end
      end
    end

    // Count the columns whose sample falls in the bin, eight at a time
    always_comb begin
      for (int unsigned column = 0; column < NUM_CORE_COLS; column++) begin
        bin_match[column] = capture_hist_occupancy_i[column] == bin;
      end
    end

    always_comb begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        group_count[group] = '0;
        for (int unsigned member = 0; member < GroupSize; member++) begin
          if (group * GroupSize + member < NUM_CORE_COLS) begin
            group_count[group] = group_count[group]
                + GroupCountWidth'(bin_match[group*GroupSize+member]);
          end
        end
      end
    end

    // Stage 1: old value and group counts
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        update_valid_s1_q <= 1'b0;
      end else begin
        update_valid_s1_q <= bin_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bin_valid) begin
        update_address_s1_q <= ram_read_address;
        update_old_s1_q     <= pass_clear_i ? '0 : ram_read_value;
        update_group_s1_q   <= group_count;
      end
    end

    // Stage 2: sum the groups
    always_comb begin
      update_total = '0;
      for (int unsigned group = 0; group < NumGroups; group++) begin
        update_total = update_total + TotalWidth'(32'(update_group_s1_q[group]));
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
        update_old_s2_q     <= update_old_s1_q;
        update_total_s2_q   <= update_total;
      end
    end

    // Stage 3: add
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        update_valid_s3_q <= 1'b0;
      end else begin
        update_valid_s3_q <= update_valid_s2_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (update_valid_s2_q) begin
        update_address_s3_q <= update_address_s2_q;
        update_value_s3_q   <= update_old_s2_q + CounterWidth'(update_total_s2_q);
      end
    end

    // Stage 4: write back
    jr_ram_1r1w #(
        .Width(CounterWidth),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i          (clk_i),
        .write_enable_i (update_valid_s3_q),
        .write_address_i(update_address_s3_q),
        .write_data_i   (update_value_s3_q),
        .read_address_i (ram_read_address),
        .read_data_o    (ram_read_value)
    );

    // Forward the bin written in this cycle, which the refresh read of the last pass bin needs
    assign bank_read_value[bank] =
        (update_valid_s3_q && (update_address_s3_q == ram_read_address)) ? update_value_s3_q
        : ram_read_value;
  end

  // Select the bank of the requested bin
  if (NumBanks > 1) begin : g_select
    assign hist_read_value_o = bank_read_value[read_hist_bin_i[BankShift-1:0]];
  end else begin : g_single
    assign hist_read_value_o = bank_read_value[0];
  end

endmodule
