// Reference model cluster compression

#include <algorithm>

#include "jr_model_impl.h"

namespace jr {

namespace {

int run_step_bits(int step) {
  if (step == 0) return 2;
  if (step <= timing::kRunStepShortMax) return 2 + timing::kRunStepShortBits;
  return 1 + timing::kRunStepLongBits;
}

int run_length_bits(int length) {
  return 1 + (length <= timing::kRunLengthShortMax ? timing::kRunLengthShortBits : timing::kRunLengthLongBits);
}

}  // namespace

// Run update of one record of core column `column`, for the four pixel columns of its region column.
// Returns the runs that the record ends, in item order.
std::vector<Run> Model::Impl::update_runs(const Record& record, int column, bool column_last) {
  std::vector<Run> ended;
  int region_col = record.q & 1;
  int bottom_row = 4 * (record.q >> 1);
  evb.run_column = column;

  for (int region_pixel_col = 0; region_pixel_col < 4; ++region_pixel_col) {
    int pixel_col = 4 * region_col + region_pixel_col;
    Run run;
    bool running = false;

    // Continue the open run when it ends right below this record and the bottom pixel is hit
    if (evb.run_open[pixel_col]) {
      const Run& open = evb.open_runs[pixel_col];
      bool adjacent = open.first_row + open.length == bottom_row;
      if (adjacent && (record.hitmap >> region_pixel_col & 1)) {
        run = open;
        running = true;
      } else {
        ended.push_back(open);
      }
      evb.run_open[pixel_col] = false;
    }

    // Extend or start runs from the bottom row up; a run ends at an unhit pixel or at its 16th pixel
    for (int row = 0; row < 4; ++row) {
      int pixel = 4 * row + region_pixel_col;
      if (!(record.hitmap >> pixel & 1)) {
        if (running) ended.push_back(run);
        running = false;
        continue;
      }
      if (!running) {
        run = Run{};
        run.pixel_col = pixel_col;
        run.first_row = bottom_row + row;
        running = true;
      }
      int tot = evb.event.tot_present && record.layout.tot ? record.tot[pixel] : 0;
      int toa = 0;
      if (evb.event.toa_present) toa = record.layout.toa ? record.toa[pixel] : kToaAbsent;
      run.tot[run.length] = static_cast<uint8_t>(tot);
      run.toa[run.length] = static_cast<uint8_t>(toa);
      if (++run.length == timing::kRunPixelsMax) {
        ended.push_back(run);
        running = false;
      }
    }

    // Keep a run that reaches the top row open for the next record of this region column
    if (running) {
      evb.open_runs[pixel_col] = run;
      evb.run_open[pixel_col] = true;
    }
  }

  // End every open run of both region columns at the column's last record
  if (column_last) {
    std::vector<Run> rest = end_open_runs();
    ended.insert(ended.end(), rest.begin(), rest.end());
  }
  std::stable_sort(ended.begin(), ended.end(), [](const Run& a, const Run& b) {
    return a.pixel_col != b.pixel_col ? a.pixel_col < b.pixel_col : a.first_row < b.first_row;
  });
  return ended;
}

std::vector<Run> Model::Impl::end_open_runs() {
  std::vector<Run> ended;
  for (int pixel_col = 0; pixel_col < timing::kPixelColsPerCoreCol; ++pixel_col) {
    if (evb.run_open[pixel_col]) ended.push_back(evb.open_runs[pixel_col]);
    evb.run_open[pixel_col] = false;
  }
  return ended;
}

// Coded size of a run record, given the reference rows and the core column of the record before
int64_t Model::Impl::run_bits(const Run& run, int column,
                              const std::array<int, timing::kPixelColsPerCoreCol>& reference, int last_column) const {
  bool new_column = column != last_column;
  int step = run.first_row - (new_column ? 0 : reference[run.pixel_col]);
  int fields = (evb.event.tot_present ? 1 : 0) + (evb.event.toa_present ? 1 : 0);
  return 1 + (new_column ? 6 : 0) + timing::kRunPixelColBits + run_step_bits(step) + run_length_bits(run.length) +
         static_cast<int64_t>(timing::kFieldBits) * fields * run.length;
}

void Model::Impl::encode_run(const Run& run, int column) {
  BitStream& stream = evb.stream;
  bool new_column = column != evb.last_record_column;
  if (new_column) evb.reference_row.fill(0);
  int step = run.first_row - evb.reference_row[run.pixel_col];

  // Write the column, the pixel column and the row step
  stream.put(new_column ? 1 : 0, 1);
  if (new_column) stream.put(static_cast<uint64_t>(column), 6);
  stream.put(static_cast<uint64_t>(run.pixel_col), timing::kRunPixelColBits);
  if (step == 0) {
    stream.put(0, 2);
  } else if (step <= timing::kRunStepShortMax) {
    stream.put(1, 2);
    stream.put(static_cast<uint64_t>(step - 1), timing::kRunStepShortBits);
  } else {
    stream.put(1, 1);
    stream.put(static_cast<uint64_t>(step), timing::kRunStepLongBits);
  }

  // Write the length, then the ToT and the ToA of every pixel from the bottom up
  bool long_run = run.length > timing::kRunLengthShortMax;
  stream.put(long_run ? 1 : 0, 1);
  stream.put(static_cast<uint64_t>(run.length - 1),
             long_run ? timing::kRunLengthLongBits : timing::kRunLengthShortBits);
  for (int pixel = 0; evb.event.tot_present && pixel < run.length; ++pixel) {
    stream.put(run.tot[pixel], timing::kFieldBits);
  }
  for (int pixel = 0; evb.event.toa_present && pixel < run.length; ++pixel) {
    stream.put(run.toa[pixel], timing::kFieldBits);
  }

  for (int pixel = 0; pixel < run.length; ++pixel) {
    int toa = evb.event.toa_present ? run.toa[pixel] : 0;
    evb.event.hits.push_back({timing::kPixelColsPerCoreCol * column + run.pixel_col, run.first_row + pixel,
                              run.tot[pixel], 0, toa});
  }
  evb.hits += run.length;
  evb.reference_row[run.pixel_col] = run.first_row + run.length;
  evb.last_record_column = column;
}

// Item of a record or of the event end. In a BUSY event the first non-empty item that would end beyond
// the cap is dropped with every later one, and a dropped item takes one packer step.
EncoderItem Model::Impl::cluster_item(const std::vector<Run>& runs, int column, ItemKind kind) {
  EncoderItem item;
  item.kind = kind;

  // Size the item from the reference rows as they stand before it
  int64_t bits = 0;
  std::array<int, timing::kPixelColsPerCoreCol> reference = evb.reference_row;
  int last_column = evb.last_record_column;
  uint32_t hits = 0;
  for (const Run& run : runs) {
    if (column != last_column) reference.fill(0);
    bits += run_bits(run, column, reference, last_column);
    reference[run.pixel_col] = run.first_row + run.length;
    last_column = column;
    hits += static_cast<uint32_t>(run.length);
  }

  // Decide the cap on the whole item
  if (!runs.empty() && !evb.dropping && evb.truncate && evb.stream.bits + bits > evb.cap_bits) evb.dropping = true;
  if (evb.dropping && !runs.empty()) {
    item.loss_column = column;
    item.loss_counter = kCounterTruncated;
    item.loss_amount = hits;
    item.parts.assign(1, 0);
    return item;
  }
  if (runs.empty()) {
    if (kind == kItemRecord) item.parts.assign(1, 0);
    return item;
  }

  // Code the runs, and give each part of 118 bits the blocks it completes
  int64_t start = evb.stream.bits;
  for (const Run& run : runs) encode_run(run, column);
  int64_t end = evb.stream.bits;
  for (int64_t from = start; from < end; from += timing::kPackPartBits) {
    int64_t to = std::min<int64_t>(from + timing::kPackPartBits, end);
    item.parts.push_back(static_cast<int>(to / 64 - from / 64));
  }
  return item;
}

// A clustered event passes every record to the encoder, and its item is made with the record's last beat
void Model::Impl::evb_take_clustered(const Beat& beat) {
  if (!beat.region_final) {
    evb.record_open = true;
    evb.open_record = beat.record;
    hold_beat();
    return;
  }
  evb.record_open = false;
  std::vector<Run> runs = update_runs(beat.record, evb.column, beat.last);
  make_item(cluster_item(runs, evb.column, kItemRecord));
}

}  // namespace jr
