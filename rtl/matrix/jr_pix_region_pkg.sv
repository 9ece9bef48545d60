// Pixel region local types

package jr_pix_region_pkg;

  import jr_pkg::*;

  // Configuration bits of one pixel
  typedef struct packed {
    logic [TrimWidth-1:0] trim;
    logic                 hitor_en;
    logic                 inj_en;
    logic                 mask;
  } pix_cfg_t;

  // Trigger state of a staging row
  typedef enum logic [1:0] {
    ROW_OPEN,
    ROW_TRIGGERED,
    ROW_REFUSED,
    ROW_EXPIRED
  } row_trig_e;

  // Trigger of this BC as the buffers compare it
  typedef struct packed {
    logic                valid;
    logic [TsWidth-1:0]  label;
    logic [TagWidth-1:0] tag;
    logic                discard;
  } region_trig_t;

  // Row leaving staging, with the match and expiry of its last BC merged in
  typedef struct packed {
    logic                    valid;
    row_trig_e               trig;
    logic [TagWidth-1:0]     tag;
    logic [TsWidth-1:0]      label;
    slot_layout_t            layout;
    logic [RegionPixels-1:0] hitmap;
  } row_retire_t;

  // Fields of an entry in the order they are sent, eight to a slot row
  typedef logic [EntrySlotRowsMax-1:0][SlotsPerRow-1:0][TotWidth-1:0] entry_slots_t;

  // Count the set bits of a hitmap
  function automatic logic [HitCountWidth-1:0] hit_count(input logic [RegionPixels-1:0] hitmap);
    logic [HitCountWidth-1:0] count;
    count = '0;
    for (int unsigned pixel = 0; pixel < RegionPixels; pixel++) begin
      count = count + HitCountWidth'(hitmap[pixel]);
    end
    return count;
  endfunction

endpackage
