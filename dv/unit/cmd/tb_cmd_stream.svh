// Clocks and command stream driver for the control unit testbenches

localparam time HalfPeriod = 1ns;
localparam int unsigned EdgesPerBc = 12;
localparam int unsigned SamplesPerBit = 3;
localparam int unsigned FrameBits = 16;

// ---------------------------------------------------------------------------
// Clocks: clk_bx rises with every twelfth clk_480 edge

logic clk_480 = 1'b0;
logic clk_bx = 1'b0;
int unsigned edge_now = 0;
bit clocks_started = 1'b0;

initial begin
  forever begin
    #(HalfPeriod);
    if (clocks_started) begin
      edge_now++;
    end
    clocks_started = 1'b1;
    clk_480 = 1'b1;
    if ((edge_now % EdgesPerBc) == 0) begin
      clk_bx = 1'b1;
    end else if ((edge_now % EdgesPerBc) == EdgesPerBc / 2) begin
      clk_bx = 1'b0;
    end
    #(HalfPeriod);
    clk_480 = 1'b0;
  end
end

function automatic int unsigned bc_now();
  return edge_now / EdgesPerBc;
endfunction

function automatic int unsigned phase_now();
  return edge_now % EdgesPerBc;
endfunction

// Wait for the negative edge inside a given phase
task automatic wait_phase(input int unsigned phase);
  do begin
    @(negedge clk_480);
  end while (phase_now() != phase);
endtask

task automatic wait_bcs(input int unsigned count);
  repeat (count * EdgesPerBc) @(negedge clk_480);
endtask

// ---------------------------------------------------------------------------
// Symbols: the 68 bytes with four ones, except 0x0F and 0xF0, in ascending order

localparam int unsigned IndexTriggerFirst = 32;
localparam int unsigned IndexNoop = 47;
localparam int unsigned IndexBcr = 48;
localparam int unsigned IndexReadL = 49;
localparam int unsigned IndexReadH = 50;
localparam int unsigned IndexWrreg = 51;
localparam int unsigned IndexRdreg = 52;
localparam int unsigned IndexCal = 53;
localparam int unsigned IndexLast = 67;

function automatic logic [7:0] symbol_code(input int unsigned index);
  int unsigned rank = 0;
  for (int unsigned code = 0; code < 256; code++) begin
    if (($countones(code) == 4) && (code != 8'h0F) && (code != 8'hF0)) begin
      if (rank == index) begin
        return 8'(code);
      end
      rank++;
    end
  end
  $fatal(1, "symbol index %0d out of range", index);
  return 8'h00;
endfunction

// Index of a symbol in the table, or -1
function automatic int symbol_index(input logic [7:0] code);
  for (int unsigned index = 0; index <= IndexLast; index++) begin
    if (symbol_code(index) == code) begin
      return int'(index);
    end
  end
  return -1;
endfunction

function automatic logic [7:0] sym_data(input int unsigned value);
  return symbol_code(value);
endfunction

function automatic logic [15:0] frame_trigger(input logic [3:0] pattern, input logic [3:0] base);
  return {symbol_code(IndexTriggerFirst - 1 + pattern), sym_data(base)};
endfunction

function automatic logic [15:0] frame_read(input logic [5:0] tag);
  return {symbol_code(tag[5] ? IndexReadH : IndexReadL), sym_data(tag[4:0])};
endfunction

function automatic logic [15:0] frame_cal(input logic [4:0] mode);
  return {symbol_code(IndexCal), sym_data(mode)};
endfunction

function automatic logic [15:0] frame_bcr();
  return {symbol_code(IndexBcr), symbol_code(IndexBcr)};
endfunction

function automatic logic [15:0] frame_noop();
  return {symbol_code(IndexNoop), symbol_code(IndexNoop)};
endfunction

function automatic logic [15:0] frame_sync();
  return 16'hF00F;
endfunction

// ---------------------------------------------------------------------------
// Stream driver: items of bits sent back to back, three clk_480 cycles per bit

// Changes that come late, so that the first sample of the new bit still reads the old value:
// every change whose count modulo 4 is set in the pattern, and a random share of the others
typedef struct {
  logic [3:0]  pattern;
  int unsigned percent;
} late_mode_t;

localparam late_mode_t LateNone = '{pattern: 4'b0000, percent: 0};
localparam late_mode_t LateAll = '{pattern: 4'b1111, percent: 0};

typedef struct {
  logic [15:0] bits;
  int unsigned length;
  int          id;
  bit          stretch;
  late_mode_t  late_mode;
} stream_item_t;

typedef struct {
  logic [15:0] bits;
  logic [15:0] late;
  int unsigned length;
  int          id;
  int unsigned start_edge;
  late_mode_t  late_mode;
} sent_item_t;

logic cmd_line = 1'b0;
bit stream_on = 1'b0;
int unsigned stream_origin = 0;
int unsigned stream_delay_ps = 300;
logic [15:0] stream_idle = 16'h0000;
stream_item_t stream_items[$];
sent_item_t sent_items[$];
int stream_next_id = 0;
stream_item_t stream_current;
logic [15:0] stream_current_late;
int unsigned stream_current_bit = 0;
bit stream_have_item = 1'b0;
late_mode_t stream_late_mode = LateNone;
logic stream_line = 1'b0;
int unsigned stream_changes = 0;

// Queue one frame and return its id
function automatic int send_frame(input logic [15:0] bits);
  stream_item_t item;
  item.bits = bits;
  item.length = FrameBits;
  item.id = stream_next_id++;
  item.late_mode = stream_late_mode;
  stream_items.push_back(item);
  return item.id;
endfunction

// Queue raw bits, which shift the frame alignment
function automatic void send_bits(input logic [15:0] bits, input int unsigned length);
  stream_item_t item;
  item.bits = bits;
  item.length = length;
  item.id = -1;
  item.late_mode = stream_late_mode;
  stream_items.push_back(item);
endfunction

// Hold the line one cycle longer after the bit before, which moves every later bit boundary
function automatic void send_stretch();
  stream_item_t item;
  item.length = 0;
  item.id = -1;
  item.stretch = 1'b1;
  stream_items.push_back(item);
endfunction

// Start the stream with its first bit at an edge and a delay after it
task automatic stream_start(input int unsigned first_edge, input int unsigned delay_ps);
  stream_origin = first_edge;
  stream_delay_ps = delay_ps;
  stream_have_item = 1'b0;
  stream_line = cmd_line;
  stream_changes = 0;
  stream_on = 1'b1;
endtask

// Draw which changes of an item come late, from the value on the line before it
function automatic logic [15:0] draw_late(input stream_item_t item);
  logic [15:0] late = '0;
  logic        line = stream_line;
  for (int unsigned index = 0; index < item.length; index++) begin
    logic value = item.bits[item.length-1-index];
    if (value != line) begin
      late[item.length-1-index] = item.late_mode.pattern[stream_changes%4];
      if (!late[item.length-1-index] && (item.late_mode.percent != 0)) begin
        late[item.length-1-index] = ($urandom_range(0, 99) < item.late_mode.percent);
      end
      stream_changes++;
    end
    line = value;
  end
  return late;
endfunction

always @(posedge clk_480) begin
  if (stream_on && (edge_now >= stream_origin)
      && (((edge_now - stream_origin) % SamplesPerBit) == 0)) begin
    logic bit_value;
    bit   late;
    if (!stream_have_item && (stream_items.size() != 0) && stream_items[0].stretch) begin
      void'(stream_items.pop_front());
      stream_origin++;
    end else begin
      if (!stream_have_item) begin
        if (stream_items.size() != 0) begin
          stream_current = stream_items.pop_front();
        end else begin
          stream_current.bits = stream_idle;
          stream_current.length = FrameBits;
          stream_current.id = -2;
          stream_current.stretch = 1'b0;
          stream_current.late_mode = stream_late_mode;
        end
        stream_current_bit = 0;
        stream_have_item = 1'b1;
        stream_current_late = draw_late(stream_current);
        sent_items.push_back('{
            bits: stream_current.bits,
            late: stream_current_late,
            length: stream_current.length,
            id: stream_current.id,
            start_edge: edge_now,
            late_mode: stream_current.late_mode
        });
      end
      bit_value = stream_current.bits[stream_current.length-1-stream_current_bit];
      late = stream_current_late[stream_current.length-1-stream_current_bit];
      stream_line = bit_value;
      stream_current_bit++;
      if (stream_current_bit == stream_current.length) begin
        stream_have_item = 1'b0;
      end

      // Delay a late change by one cycle, past the edge of the first sample
      cmd_line <= #(stream_delay_ps * 1ps + (late ? 2 * HalfPeriod : 0)) bit_value;
    end
  end
end

// Wait until every queued item has been sent
task automatic stream_drain();
  while ((stream_items.size() != 0) || stream_have_item) begin
    @(negedge clk_480);
  end
endtask
