// Forced upset in register copies

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <initializer_list>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "build_options.h"
#include "harness.h"
#include "spec_constants.h"
#include "verilated_vpi.h"

namespace {

constexpr int kCopies = 3;
constexpr int kLatency = 200;
constexpr int kLatencyBit = 3;
constexpr int kLatencyWidth = 10;
constexpr int kTagStateBits = 2;
constexpr int kSearchBcs = 600;
constexpr int kTrafficBcs = 600;

// Trigger unit sites
constexpr int kBcidBit = 4;
constexpr int kTagTimeout = 300;
constexpr int kStartFirstBit = 9;
constexpr int kStartLastBit = 15;
constexpr int kStartSearchFromBc = 700;
constexpr int kQueueEntryBits = 8;
constexpr int kQueueStateBits = 42;
constexpr int kQueueHeadValidBit = 8;
constexpr int kQueueCountLsb = 21;
constexpr int kQueueCountBits = 7;
constexpr int kQueueReadLsb = 28;
constexpr int kQueueReadBits = 7;
constexpr int kSweepBcs = 40;
constexpr double kBurstTriggerRate = 0.1;

// Split a hierarchical name into its scopes. Netlist instance names hold the
// source hierarchy as dots or slashes inside one escaped name, so both count.
std::vector<std::string> scopes_of(const std::string& name) {
  std::vector<std::string> scopes;
  std::string scope;
  for (char c : name) {
    if (c == '\\' || c == ' ') continue;
    if (c == '.' || c == '/') {
      if (!scope.empty()) scopes.push_back(scope);
      scope.clear();
    } else {
      scope += c;
    }
  }
  if (!scope.empty()) scopes.push_back(scope);
  return scopes;
}

// True when the scopes of a register path appear in order in a copy's path
bool path_holds(const std::vector<std::string>& path, const std::vector<std::string>& wanted) {
  size_t next = 0;
  for (const auto& scope : path) {
    if (next < wanted.size() && scope == wanted[next]) next++;
  }
  return next == wanted.size() && !path.empty() && path.back() == wanted.back();
}

// True for the name of a copy flip-flop cell: value_q, then an index, a suffix or nothing
bool cell_of_copy(const std::string& name) {
  const std::string stem = "value_q";
  if (name.rfind(stem, 0) != 0) return false;
  return name.size() == stem.size() || name[stem.size()] == '[' || name[stem.size()] == '$';
}

vpiHandle child_named(vpiHandle parent, const char* name) {
  for (int kind : {vpiReg, vpiNet}) {
    vpiHandle iterator = vpi_iterate(kind, parent);
    if (!iterator) continue;
    while (vpiHandle child = vpi_scan(iterator)) {
      const char* child_name = vpi_get_str(vpiName, child);
      if (child_name && std::strcmp(child_name, name) == 0) {
        vpi_free_object(iterator);
        return child;
      }
    }
  }
  return nullptr;
}

int read_bit(vpiHandle handle, int bit) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  return (value.value.vector[bit / 32].aval >> (bit % 32)) & 1;
}

// Every copy flip-flop of the design: a value_q register of a jr_tmr_copy in
// RTL, or one flip-flop cell per bit in a netlist
class CopyIndex {
 public:
  CopyIndex() {
    vpiHandle tops = vpi_iterate(vpiModule, nullptr);
    if (!tops) return;
    while (vpiHandle top = vpi_scan(tops)) visit(top);
  }

  bool netlist() const { return cells_ > 0; }
  size_t size() const { return copies_.size(); }

  // Registers found, named by their path below the top and the copies present
  std::string names() const {
    std::map<std::string, std::string> letters;
    for (const auto& copy : copies_) {
      std::string name;
      for (size_t i = 2; i < copy.path.size(); i++) name += (name.empty() ? "" : ".") + copy.path[i];
      letters[name] += static_cast<char>('a' + copy.letter);
    }
    std::string text;
    for (const auto& [name, found] : letters) text += (text.empty() ? "" : ", ") + name + " (" + found + ")";
    return text;
  }

  // One copy of a register: its path scopes and either the RTL variable or the cells by bit
  struct Copy {
    std::vector<std::string> path;
    int letter = 0;
    vpiHandle variable = nullptr;
    int width = 0;
    std::map<int, vpiHandle> cells;
  };

  const Copy* find(const std::string& register_path, int copy) const {
    std::vector<std::string> wanted = scopes_of(register_path);
    for (const auto& candidate : copies_) {
      if (candidate.letter == copy && path_holds(candidate.path, wanted)) return &candidate;
    }
    return nullptr;
  }

 private:
  void visit(vpiHandle module) {
    const char* full_name = vpi_get_str(vpiFullName, module);
    std::vector<std::string> scopes = scopes_of(full_name ? full_name : "");
    size_t count = scopes.size();

    // Record a register copy of RTL
    if (count >= 1 && scopes[count - 1].rfind("u_copy_", 0) == 0 && scopes[count - 1].size() == 8) {
      if (vpiHandle variable = child_named(module, "value_q")) {
        Copy& copy = entry(std::vector<std::string>(scopes.begin(), scopes.end() - 1), scopes[count - 1][7]);
        copy.variable = variable;
        copy.width = vpi_get(vpiSize, variable);
        return;
      }
    }

    // Record one flip-flop cell of a netlist copy, named value_q[bit] after synthesis, or
    // value_q alone in a copy of one bit
    if (count >= 2 && scopes[count - 2].rfind("u_copy_", 0) == 0 && scopes[count - 2].size() == 8 &&
        cell_of_copy(scopes[count - 1])) {
      int bit = scopes[count - 1][std::strlen("value_q")] == '['
                    ? std::atoi(scopes[count - 1].c_str() + std::strlen("value_q["))
                    : 0;
      Copy& copy = entry(std::vector<std::string>(scopes.begin(), scopes.end() - 2), scopes[count - 2][7]);
      copy.cells[bit] = module;
      copy.width = std::max(copy.width, bit + 1);
      cells_++;
      return;
    }

    vpiHandle children = vpi_iterate(vpiModule, module);
    if (!children) return;
    while (vpiHandle child = vpi_scan(children)) visit(child);
  }

  Copy& entry(const std::vector<std::string>& path, char letter) {
    for (auto& copy : copies_) {
      if (copy.path == path && copy.letter == letter - 'a') return copy;
    }
    copies_.push_back(Copy{path, letter - 'a', nullptr, 0, {}});
    return copies_.back();
  }

  std::vector<Copy> copies_;
  size_t cells_ = 0;
};

// One bit of a triplicated register, in all three copies
class TmrBit {
 public:
  TmrBit(harness::Harness& h, const CopyIndex& index, const std::string& register_path)
      : h_(h), name_(register_path) {
    for (int copy = 0; copy < kCopies; copy++) {
      copies_[copy] = index.find(register_path, copy);
      if (!copies_[copy]) {
        h_.error("no copy " + std::string(1, static_cast<char>('a' + copy)) + " of " + register_path +
                 " in the design");
        found_ = false;
      }
    }
  }

  bool found() const { return found_; }
  int width() const { return found_ ? copies_[0]->width : 0; }

  // Value of one bit of one copy
  int value(int copy, int bit) const {
    const CopyIndex::Copy& c = *copies_[copy];
    if (c.variable) return read_bit(c.variable, bit);
    auto cell = c.cells.find(bit);
    if (cell == c.cells.end()) return -1;
    if (vpiHandle q = child_named(cell->second, "Q")) return read_bit(q, 0);
    if (vpiHandle qn = child_named(cell->second, "QN")) return read_bit(qn, 0) ^ 1;
    return -1;
  }

  // Flip one bit of the given copies. RTL takes a deposit into the register. A
  // netlist cell holds its state in a primitive that takes no deposit, so its
  // data pin is forced to the inverse over one clock edge and then released.
  // Where each copy is a module of its own, its input port keeps the force inside
  // that copy. In a flat netlist the three copies of a bit share one data net, so
  // the force upsets all three, and the checks after the flip report it.
  bool flip(const std::vector<int>& copies, int bit) {
    std::vector<vpiHandle> forced;
    for (int copy : copies) {
      const CopyIndex::Copy& c = *copies_[copy];
      if (c.variable) {
        s_vpi_value value;
        value.format = vpiVectorVal;
        vpi_get_value(c.variable, &value);
        value.value.vector[bit / 32].aval ^= 1u << (bit % 32);
        vpi_put_value(c.variable, &value, nullptr, vpiNoDelay);
        continue;
      }
      auto cell = c.cells.find(bit);
      vpiHandle data = cell == c.cells.end() ? nullptr : child_named(cell->second, "D");
      if (!data) {
        h_.error(name_ + ": no data pin in the cell of bit " + std::to_string(bit));
        return false;
      }
      s_vpi_value value;
      value.format = vpiIntVal;
      vpi_get_value(data, &value);
      value.value.integer ^= 1;
      vpi_put_value(data, &value, nullptr, vpiForceFlag);
      forced.push_back(data);
    }
    if (!forced.empty()) {
      h_.run_edges(1);
      for (vpiHandle data : forced) {
        s_vpi_value value;
        value.format = vpiIntVal;
        vpi_put_value(data, &value, nullptr, vpiReleaseFlag);
      }
    }
    return true;
  }

  std::string values(int bit) const {
    std::string text;
    for (int copy = 0; copy < kCopies; copy++) text += std::to_string(value(copy, bit));
    return text;
  }

 private:
  harness::Harness& h_;
  std::string name_;
  const CopyIndex::Copy* copies_[kCopies] = {};
  bool found_ = true;
};

// True when every register is in the design, else one more fault
bool all_found(std::initializer_list<const TmrBit*> targets, int& faults) {
  for (const TmrBit* target : targets) {
    if (!target->found()) {
      faults++;
      return false;
    }
  }
  return true;
}

// True when a tag waits for its read in all three copies of the tag states
bool waits_for_read(const TmrBit& tag_state, int tag) {
  int bit = tag * kTagStateBits;
  return tag_state.values(bit) == "111" && tag_state.values(bit + 1) == "000";
}

// Copies that an upset flips: the first, or the first two
std::vector<int> flipped_copies(int copies) { return copies == 1 ? std::vector<int>{0} : std::vector<int>{0, 1}; }

// Report an upset and flip its copies, counting a fault when the flip fails
bool flip_copies(harness::Harness& h, TmrBit& target, const std::string& what, int bit, int copies, int& faults) {
  h.progress("upset " + what + " (bit " + std::to_string(bit) + ") in " + std::to_string(copies) +
             (copies == 1 ? " copy" : " copies") + ", copies read " + target.values(bit));
  if (target.flip(flipped_copies(copies), bit)) return true;
  faults++;
  return false;
}

// Report the copies right after a flip, counting a fault when it did not take
void check_taken(harness::Harness& h, const TmrBit& target, const std::string& what, int bit, bool took,
                 int& faults) {
  std::string taken = target.values(bit);
  h.progress("after the upset the copies read " + taken);
  if (!took) {
    h.error(what + ": the upset did not take, copies read " + taken);
    faults++;
  }
}

// Upset one bit, then check that the flip took and what the next edge made of it
void upset(harness::Harness& h, TmrBit& target, const std::string& what, int bit, int copies,
           int& faults) {
  int before = target.value(2, bit);
  if (!flip_copies(h, target, what, bit, copies, faults)) return;

  // The flipped copies differ from the copy left alone
  bool took = true;
  for (int copy : flipped_copies(copies)) took = took && target.value(copy, bit) == (before ^ 1);
  took = took && target.value(2, bit) == before;
  check_taken(h, target, what, bit, took, faults);

  // One copy is repaired from the vote; two copies outvote the third
  h.run_edges(1);
  int expected = copies == 1 ? before : before ^ 1;
  std::string next = target.values(bit);
  bool settled = true;
  for (int copy = 0; copy < kCopies; copy++) settled = settled && target.value(copy, bit) == expected;
  h.progress(std::string(copies == 1 ? "repaired" : "outvoted") + " at the next edge, copies read " + next);
  if (!settled) {
    h.error(what + ": copies read " + next + " one edge after the upset, expected all " +
            std::to_string(expected));
    faults++;
  }
}

// ---------------------------------------------------------------------------
// Command, timer and calibration sites

// Registers of the command path, the BC timer and calibration, each with the bit to upset.
// A negative bit counts from the top of the register.
struct CommandSite {
  const char* path;
  int bit;
};

const CommandSite kCommandSites[] = {
    {"u_bx_timer.u_phase", 2},         {"u_bx_timer.u_ts", 4},
    {"u_cmd.u_sampler.u_state", -2},   {"u_cmd.u_framer.u_shift", 7},
    {"u_cmd.u_decode.u_address", 3},   {"u_cmd.u_decode.u_data", 9},
    {"u_cmd.u_decode.u_hold_valid", 0}, {"u_cmd.u_decode.u_hold", 0},
    {"u_cal.u_injection", 0},          {"u_cal.u_index", 0},
    {"u_cal.u_busy", 0},               {"u_cal.u_strobe", 0},
};

constexpr int kTimestampBit = 4;
constexpr int kCommandSpacingBcs = 40;

// Upset one bit of a register that may change at every edge, such as a counter or a
// shift register. The flipped copies must differ from the third, and one edge later all
// three must agree: on the voted value with one copy, on the flipped value with two.
void upset_moving(harness::Harness& h, TmrBit& target, const std::string& what, int bit, int copies,
                  int& faults) {
  if (!flip_copies(h, target, what, bit, copies, faults)) return;
  bool took = true;
  for (int copy : flipped_copies(copies)) took = took && target.value(copy, bit) != target.value(2, bit);
  if (copies == 1) took = took && target.value(1, bit) == target.value(2, bit);
  check_taken(h, target, what, bit, took, faults);

  h.run_edges(1);
  bool agree = true;
  for (int other = 0; other < target.width(); other++) {
    agree = agree && target.value(0, other) == target.value(1, other) &&
            target.value(1, other) == target.value(2, other);
  }
  h.progress(std::string(copies == 1 ? "repaired" : "outvoted") + " at the next edge, copies read " +
             target.values(bit));
  if (!agree) {
    h.error(what + ": the copies still disagree one edge after the upset");
    faults++;
  }
}

// Field of one copy, low bit first
int field_of(const TmrBit& target, int copy, int lsb, int width) {
  int value = 0;
  for (int bit = 0; bit < width; bit++) value |= target.value(copy, lsb + bit) << bit;
  return value;
}

// ---------------------------------------------------------------------------
// Trigger unit sites

// Upset one copy of a register that may change at any edge, and check that the
// flipped copy stands alone and is repaired at the next edge
void upset_one_copy(harness::Harness& h, TmrBit& target, const std::string& what, int bit, int& faults) {
  if (!flip_copies(h, target, what, bit, 1, faults)) return;
  check_taken(h, target, what, bit,
              target.value(1, bit) == target.value(2, bit) && target.value(0, bit) != target.value(1, bit), faults);
  h.run_edges(1);
  std::string next = target.values(bit);
  h.progress("repaired at the next edge, copies read " + next);
  if (target.value(0, bit) != target.value(1, bit) || target.value(1, bit) != target.value(2, bit)) {
    h.error(what + ": copies read " + next + " one edge after the upset");
    faults++;
  }
}

// Upset a bit of the BCID counter, which every later event header shows
void upset_bcid_site(harness::Harness& h, const CopyIndex& index, int copies, int& faults) {
  TmrBit bcid(h, index, "u_trig.u_bcast.u_bcid_now");
  if (!all_found({&bcid}, faults)) return;
  upset(h, bcid, "BCID counter", kBcidBit, copies, faults);
  h.run_bcs(kTrafficBcs);
}

// Upset the tag of a read that waits in the read queue behind the head. Reads
// that follow their triggers closely are held at the head, so a short burst of
// them fills the queue.
void upset_queue_entry(harness::Harness& h, const CopyIndex& index, int copies, int& faults) {
  TmrBit entries(h, index, "u_trig.u_queue.u_entries");
  TmrBit state(h, index, "u_trig.u_queue.u_state");
  if (!all_found({&entries, &state}, faults)) return;
  if (!h.check(state.width() == kQueueStateBits,
               "read queue state holds " + std::to_string(state.width()) + " bits, not " +
                   std::to_string(kQueueStateBits))) {
    faults++;
    return;
  }
  h.commands().set_trigger_rate(kBurstTriggerRate);
  h.commands().set_read_delay(2);
  int place = -1;
  for (int bc = 0; bc < kSearchBcs && place < 0; bc++) {
    h.run_bcs(1);
    bool head_valid = state.value(2, kQueueHeadValidBit) == 1;
    int count = field_of(state, 2, kQueueCountLsb, kQueueCountBits);
    if (head_valid && count > 0) place = field_of(state, 2, kQueueReadLsb, kQueueReadBits);
  }
  h.commands().set_trigger_rate(1.0 / 40.0);
  h.commands().set_read_delay(30);
  if (!h.check(place >= 0, "no read waited behind the head within " + std::to_string(kSearchBcs) + " BCs")) {
    faults++;
    return;
  }
  upset(h, entries, "tag of the read in queue place " + std::to_string(place), place * kQueueEntryBits, copies,
        faults);
  h.run_bcs(kTrafficBcs);
}

// Lower the start time of the newest pending tag by 512 BCs or more, which
// times it out at the next scan when two copies flip
void upset_tag_start(harness::Harness& h, const CopyIndex& index, int copies, int& faults) {
  TmrBit start(h, index, "u_trig.u_table.u_start");
  TmrBit tag_state(h, index, "u_trig.u_table.u_state");
  if (!all_found({&start, &tag_state}, faults)) return;
  int start_bits = start.width() / harness::kNumTags;
  if (h.bc() < kStartSearchFromBc) h.run_bcs(kStartSearchFromBc - h.bc());
  int chosen = -1;
  int chosen_bit = -1;
  for (int bc = 0; bc < kSearchBcs && chosen < 0; bc++) {
    int newest = -1;
    for (int tag = 0; tag < harness::kNumTags; tag++) {
      if (!waits_for_read(tag_state, tag)) continue;
      int value = field_of(start, 2, tag * start_bits, start_bits);
      if (value > newest) {
        newest = value;
        chosen = tag;
      }
    }
    if (chosen >= 0) {
      for (int bit = kStartFirstBit; bit <= kStartLastBit; bit++) {
        if ((newest >> bit) & 1) chosen_bit = bit;
      }
      if (chosen_bit < 0) chosen = -1;
    }
    if (chosen < 0) h.run_bcs(1);
  }
  if (!h.check(chosen >= 0, "no pending tag with a start time of 512 BCs or more within " +
                                std::to_string(kSearchBcs) + " BCs")) {
    faults++;
    return;
  }
  upset(h, start, "start time of tag " + std::to_string(chosen), chosen * start_bits + chosen_bit, copies,
        faults);
  h.run_bcs(kTrafficBcs);
}

// Upset one copy of a random bit of every triplicated register of the trigger unit
void sweep_trig(harness::Harness& h, const CopyIndex& index, uint32_t seed, int& faults) {
  static const char* const kRegisters[] = {
      "u_trig.u_start_count",         "u_trig.u_bcast.u_bc_count",      "u_trig.u_bcast.u_slots",
      "u_trig.u_bcast.u_seen",        "u_trig.u_bcast.u_bcid_now",      "u_trig.u_bcast.u_block",
      "u_trig.u_bcast.u_block_valid", "u_trig.u_bcast.u_history",       "u_trig.u_bcast.u_since_reset",
      "u_trig.u_table.u_state",       "u_trig.u_table.u_start",         "u_trig.u_table.u_bcid",
      "u_trig.u_table.u_matrix_reset", "u_trig.u_queue.u_state",        "u_trig.u_queue.u_entries",
      "u_trig.u_queue.u_settle",      "u_trig.u_queue.u_issue",         "u_trig.u_queue.u_bcast_read",
      "u_trig.u_stream.u_marks"};
  uint32_t random = seed * 2654435761u + 1;
  for (const char* name : kRegisters) {
    TmrBit target(h, index, name);
    if (!all_found({&target}, faults)) continue;
    random = random * 1664525u + 1013904223u;
    int bit = static_cast<int>((random >> 8) % static_cast<uint32_t>(target.width()));
    upset_one_copy(h, target, name, bit, faults);
    h.run_bcs(kSweepBcs);
  }
}

// ---------------------------------------------------------------------------
// Streaming sites

constexpr int kStreamLatency = 32;
constexpr int kStreamFrameCode = 2;
constexpr int kStreamLanesCode = 2;
constexpr double kStreamPixelRateHz = 50e3;
constexpr int kStreamStatusBit = 3;
constexpr int kStreamSettleBcs = 100;
constexpr int kStreamExitBcs = 68;
constexpr int kFrameTagSearchBcs = 200;
constexpr int kFrameTagWriteBcs = 2;
constexpr int kTagBits = 6;

// Field positions, low bit first. STREAM_CTRL.enable and FRAME_LENGTH.code sit
// above the pixel configuration and monitor select fields of the global word.
constexpr int kGlobalFrameCodeLsb = 17;
constexpr int kGlobalStreamEnableBit = 19;
constexpr int kForceCodeLsb = 0;
constexpr int kForceLatencyLsb = 2;
constexpr int kForceBits = 12;
constexpr int kModeEnableSeenBit = 0;
constexpr int kModeStreamingBit = 1;
constexpr int kModeBits = 2;
constexpr int kFrameLastTagLsb = 0;
constexpr int kFrameTagLsb = 6;
constexpr int kFrameAcceptedBit = 12;
constexpr int kFrameBits = 13;
constexpr int kChoiceFoundBit = 6;
constexpr int kChoiceBits = 7;
constexpr int kSearchBits = 65;
constexpr int kInfoBits = 3;
constexpr int kInfoCodeLsb = 0;
constexpr int kInfoStreamBit = 2;
constexpr int kStartBit = 2;
constexpr int kFirstBcidBit = 4;
constexpr int kFirstTimestampBit = 1;

// True when a register has the width that the field positions above assume
bool width_is(harness::Harness& h, const TmrBit& target, const std::string& what, int width, int& faults) {
  if (h.check(target.width() == width, what + " holds " + std::to_string(target.width()) + " bits, not " +
                                           std::to_string(width))) {
    return true;
  }
  faults++;
  return false;
}

// Check a field in all three copies before the upset relies on its position
bool field_reads(harness::Harness& h, const TmrBit& target, const std::string& what, int lsb, int width,
                 int expected, int& faults) {
  bool same = true;
  for (int copy = 0; copy < kCopies; copy++) same = same && field_of(target, copy, lsb, width) == expected;
  if (h.check(same, what + " reads " + std::to_string(field_of(target, 0, lsb, width)) + ", " +
                        std::to_string(field_of(target, 1, lsb, width)) + ", " +
                        std::to_string(field_of(target, 2, lsb, width)) + " in the copies, expected " +
                        std::to_string(expected))) {
    return true;
  }
  faults++;
  return false;
}

// Wait until the next frame has taken its tag and the tag table holds its first
// BCID and timestamp; -1 when no frame started
int next_frame_tag(harness::Harness& h, const TmrBit& frame) {
  int current = field_of(frame, 2, kFrameTagLsb, kTagBits);
  for (int bc = 0; bc < kFrameTagSearchBcs; bc++) {
    h.run_bcs(1);
    int tag = field_of(frame, 2, kFrameTagLsb, kTagBits);
    if (tag != current && frame.value(2, kFrameAcceptedBit) == 1) {
      h.run_bcs(kFrameTagWriteBcs);
      h.progress("frame tag " + std::to_string(tag) + " taken");
      return tag;
    }
  }
  h.error("no frame took a new tag within " + std::to_string(kFrameTagSearchBcs) + " BCs");
  return -1;
}

// Set up a stream of 32-BC frames at LATENCY 32 on four lanes, with clusters
void enter_stream(harness::Harness& h, const TmrBit& global, int& faults) {
  h.start(kStreamLanesCode);
  h.write("LATENCY", kStreamLatency);
  h.write("FRAME_LENGTH", kStreamFrameCode);
  h.wait_commands();

  // Zero the BCID, so that frames start on its grid
  h.commands().queue({{harness::kFrameBcr}, "bcr"});
  h.wait_commands();
  h.run_bcs(kStreamLatency + 2 * harness::kBcsPerFrame);

  harness::ClusterConfig clusters;
  clusters.pixel_rate_hz = kStreamPixelRateHz;
  h.use_clusters(clusters);
  if (global.found()) {
    field_reads(h, global, "STREAM_CTRL.enable before the entry", kGlobalStreamEnableBit, 1, 0, faults);
  }
  h.write("STREAM_CTRL", 1);
  h.wait_commands();
  h.run_bcs(kStreamSettleBcs);
  int64_t status = h.read("STATUS");
  if (!h.check(status >= 0 && ((status >> kStreamStatusBit) & 1), "STATUS.streaming is clear after the entry")) {
    faults++;
  }
  if (global.found()) {
    field_reads(h, global, "STREAM_CTRL.enable", kGlobalStreamEnableBit, 1, 1, faults);
    field_reads(h, global, "FRAME_LENGTH.code", kGlobalFrameCodeLsb, 2, kStreamFrameCode, faults);
  }
}

// Leave the mode, read every frame out, and compare the registers and counters
void leave_stream(harness::Harness& h) {
  h.stop_clusters();
  h.write("STREAM_CTRL", 0);
  h.wait_commands();
  h.run_bcs(kStreamExitBcs);
  h.drain();
  for (const auto& [name, expected] : std::initializer_list<std::pair<const char*, int>>{
           {"LATENCY", kStreamLatency}, {"FRAME_LENGTH", kStreamFrameCode}, {"STREAM_CTRL", 0}}) {
    int64_t value = h.read(name);
    h.check(value == expected, std::string(name) + " reads " + std::to_string(value) + " after the stream, expected " +
                                   std::to_string(expected));
  }
  int64_t frames = 0;
  for (const auto& event : h.scoreboard().received()) frames += event.stream;
  h.progress(std::to_string(frames) + " frame events received");
  h.check(frames > 0, "no frame event was received");
  h.check_counters();
}

// Upset one copy of every streaming register, and of the tag table fields of a running frame
void stream_one_copy(harness::Harness& h, const CopyIndex& index, TmrBit& global, uint32_t seed, int& faults) {
  TmrBit force(h, index, "u_trig.u_stream.u_force");
  TmrBit mode(h, index, "u_trig.u_stream.u_mode");
  TmrBit search(h, index, "u_trig.u_stream.u_search");
  TmrBit choice(h, index, "u_trig.u_stream.u_choice");
  TmrBit frame(h, index, "u_trig.u_stream.u_frame");
  TmrBit start(h, index, "u_trig.u_table.u_start");
  TmrBit bcid(h, index, "u_trig.u_table.u_bcid");
  TmrBit first_ts(h, index, "u_trig.u_table.u_first_ts");
  TmrBit info(h, index, "u_trig.u_table.u_frame_info");
  TmrBit marks(h, index, "u_trig.u_stream.u_marks");
  if (!all_found({&global, &force, &mode, &search, &choice, &frame, &start, &bcid, &first_ts, &info, &marks}, faults)) {
    return;
  }
  if (!width_is(h, force, "u_stream.u_force", kForceBits, faults) ||
      !width_is(h, mode, "u_stream.u_mode", kModeBits, faults) ||
      !width_is(h, search, "u_stream.u_search", kSearchBits, faults) ||
      !width_is(h, choice, "u_stream.u_choice", kChoiceBits, faults) ||
      !width_is(h, frame, "u_stream.u_frame", kFrameBits, faults) ||
      !width_is(h, info, "u_table.u_frame_info", kInfoBits * harness::kNumTags, faults)) {
    return;
  }

  // Registers that hold their value while streaming
  if (field_reads(h, force, "latency in force", kForceLatencyLsb, kLatencyWidth, kStreamLatency, faults) &&
      field_reads(h, force, "frame length code in force", kForceCodeLsb, 2, kStreamFrameCode, faults)) {
    upset(h, force, "latency in force bit 3", kForceLatencyLsb + 3, 1, faults);
    h.run_bcs(kSweepBcs);
    upset(h, force, "frame length code in force bit 1", kForceCodeLsb + 1, 1, faults);
    h.run_bcs(kSweepBcs);
  }
  upset(h, global, "STREAM_CTRL.enable", kGlobalStreamEnableBit, 1, faults);
  h.run_bcs(kSweepBcs);
  upset(h, global, "FRAME_LENGTH.code bit 1", kGlobalFrameCodeLsb + 1, 1, faults);
  h.run_bcs(kSweepBcs);

  // Mode latch, tag search, choice and running frame, which change at frame boundaries
  uint32_t random = seed * 2654435761u + 7;
  random = random * 1664525u + 1013904223u;
  int search_bit = static_cast<int>((random >> 8) % static_cast<uint32_t>(kSearchBits));
  random = random * 1664525u + 1013904223u;
  int marks_bit = static_cast<int>((random >> 8) % static_cast<uint32_t>(marks.width()));
  struct MovingSite {
    TmrBit* target;
    const char* what;
    int bit;
  };
  const MovingSite moving[] = {
      {&mode, "mode latch, streaming", kModeStreamingBit},
      {&mode, "mode latch, enable seen", kModeEnableSeenBit},
      {&search, "tag search", search_bit},
      {&choice, "tag choice, found", kChoiceFoundBit},
      {&choice, "tag choice, tag bit 0", 0},
      {&frame, "running frame, accepted", kFrameAcceptedBit},
      {&frame, "running frame, tag bit 0", kFrameTagLsb},
      {&frame, "running frame, last tag bit 0", kFrameLastTagLsb},
      {&marks, "phase marks", marks_bit},
  };
  for (const MovingSite& site : moving) {
    upset_one_copy(h, *site.target, site.what, site.bit, faults);
    h.run_bcs(kSweepBcs);
  }

  // Tag table fields of a frame that has just taken its tag, one frame each
  struct TagSite {
    TmrBit* target;
    const char* what;
    int bit;
  };
  const TagSite tag_sites[] = {
      {&start, "trigger time", kStartBit},
      {&bcid, "first BCID", kFirstBcidBit},
      {&first_ts, "first timestamp", kFirstTimestampBit},
      {&info, "stream mark", kInfoStreamBit},
      {&info, "frame length code bit 1", kInfoCodeLsb + 1},
  };
  for (const TagSite& site : tag_sites) {
    int tag = next_frame_tag(h, frame);
    if (tag < 0) {
      faults++;
      break;
    }
    int bits = site.target->width() / harness::kNumTags;
    upset_one_copy(h, *site.target, std::string(site.what) + " of tag " + std::to_string(tag), tag * bits + site.bit,
                   faults);
  }
  h.run_bcs(kTrafficBcs);
}

// Upset two copies of one streaming register, which must be seen
void stream_two_copies(harness::Harness& h, const CopyIndex& index, const std::string& site, int& faults) {
  if (site == "stream_latency") {
    TmrBit force(h, index, "u_trig.u_stream.u_force");
    if (!all_found({&force}, faults) || !width_is(h, force, "u_stream.u_force", kForceBits, faults)) return;
    if (!field_reads(h, force, "latency in force", kForceLatencyLsb, kLatencyWidth, kStreamLatency, faults)) return;
    upset(h, force, "latency in force bit 3", kForceLatencyLsb + 3, 2, faults);
  } else {
    TmrBit frame(h, index, "u_trig.u_stream.u_frame");
    TmrBit info(h, index, "u_trig.u_table.u_frame_info");
    if (!all_found({&frame, &info}, faults) || !width_is(h, frame, "u_stream.u_frame", kFrameBits, faults) ||
        !width_is(h, info, "u_table.u_frame_info", kInfoBits * harness::kNumTags, faults)) {
      return;
    }
    int tag = next_frame_tag(h, frame);
    if (tag < 0) {
      faults++;
      return;
    }
    if (!field_reads(h, info, "frame length code of tag " + std::to_string(tag), tag * kInfoBits + kInfoCodeLsb, 2,
                     kStreamFrameCode, faults)) {
      return;
    }
    upset(h, info, "frame length code of tag " + std::to_string(tag), tag * kInfoBits + kInfoCodeLsb, 2, faults);
  }
  h.run_bcs(kTrafficBcs);
}

// Pass or fail: one copy must change nothing, two copies must be seen
int conclude(harness::Harness& h, int copies, int faults) {
  int errors = h.finish();
  bool passed = false;
  if (copies == 1) {
    passed = errors == 0;
  } else {
    passed = faults == 0 && errors > 0;
    std::printf("[register_double_upset] %s: %d errors after the double upset%s\n",
                passed ? "the change was seen" : "the change was not seen", errors,
                faults == 0 ? "" : ", and the upset itself failed");
  }
  std::printf("%s\n", passed ? "1 passed, 0 failed" : "0 passed, 1 failed");
  return passed ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  using harness::plusarg;
  harness::save_command_line(argc, argv);
  uint32_t seed = static_cast<uint32_t>(std::stoul(plusarg(argc, argv, "seed", "1")));
  int copies = std::stoi(plusarg(argc, argv, "upset_copies", "1"));
  std::string site = plusarg(argc, argv, "upset_site", "all");
  bool upset_latency = site == "both" || site == "all" || site == "latency";
  bool upset_tag_state = site == "both" || site == "all" || site == "tag_state";

  // Trigger unit sites; the sweep upsets one copy only
  bool upset_bcid = site == "all" || site == "bcid";
  bool upset_queue = site == "all" || site == "queue_entry";
  bool upset_start = site == "all" || site == "tag_start";
  bool upset_sweep = (site == "all" && copies == 1) || site == "trig_sweep";
  bool trig_site = upset_bcid || upset_queue || upset_start || upset_sweep;

  // Command, timer and calibration sites; every register of them with one copy only
  bool upset_command = (site == "all" && copies == 1) || site == "command";
  bool upset_timestamp = site == "timestamp";
  bool command_site = upset_command || upset_timestamp;

  // Streaming sites, in a run of their own
  bool stream_site = site == "stream" || site == "stream_latency" || site == "stream_frame_info";

  if ((copies != 1 && copies != 2) ||
      !(upset_latency || upset_tag_state || trig_site || command_site || stream_site) ||
      ((site == "trig_sweep" || site == "stream") && copies != 1)) {
    std::printf(
        "FAIL: +upset_copies must be 1 or 2 and +upset_site both, all, latency, tag_state, bcid, "
        "queue_entry, tag_start, trig_sweep (one copy only), command, timestamp, stream (one copy only), "
        "stream_latency or stream_frame_info\n");
    return 1;
  }

  harness::Harness h(harness::build_options(copies == 1 ? "register_upset" : "register_double_upset", seed));

  // Find the copy flip-flops of both registers
  CopyIndex index;
  h.progress("found " + std::to_string(index.size()) + " register copies in the " +
             (index.netlist() ? "netlist" : "RTL") + ": " + index.names());

  // Upset streaming state while a stream runs, then read every frame out
  if (stream_site) {
    int faults = 0;
    TmrBit global(h, index, "u_cfg.u_global");
    if (!global.found()) faults++;
    enter_stream(h, global, faults);
    if (site == "stream") {
      stream_one_copy(h, index, global, seed, faults);
    } else {
      stream_two_copies(h, index, site, faults);
    }
    leave_stream(h);
    return conclude(h, copies, faults);
  }
  TmrBit global(h, index, "u_cfg.u_global");
  TmrBit tag_state(h, index, "u_trig.u_table.u_state");
  int faults = 0;
  if (!global.found() || !tag_state.found()) faults++;

  // Command path, timer and calibration copies
  std::vector<TmrBit> command_sites;
  command_sites.reserve(std::size(kCommandSites));
  for (const CommandSite& command_site : kCommandSites) {
    command_sites.emplace_back(h, index, command_site.path);
    if (!command_sites.back().found()) faults++;
  }

  h.start(2);
  h.write("LATENCY", kLatency);
  h.wait_commands();
  h.check(h.read("LATENCY") == kLatency,
          "LATENCY does not read " + std::to_string(kLatency) + " before the upset");
  if (upset_start) {
    h.write("TAG_TIMEOUT", kTagTimeout);
    h.wait_commands();
  }

  // Run triggers and clusters throughout
  h.commands().set_trigger_rate(1.0 / 40.0);
  h.commands().set_read_delay(30);
  harness::ClusterConfig clusters;
  clusters.pixel_rate_hz = 50e3;
  h.use_clusters(clusters);
  h.run_bcs(200);

  // Upset a LATENCY bit. LATENCY is the top field of the global word, so check
  // the field in one copy before relying on that.
  int latency_lsb = global.width() - kLatencyWidth;
  if (upset_latency && global.found()) {
    int field = 0;
    for (int bit = 0; bit < kLatencyWidth; bit++) field |= global.value(0, latency_lsb + bit) << bit;
    if (!h.check(field == kLatency, "LATENCY field of copy a reads " + std::to_string(field))) {
      faults++;
    } else {
      upset(h, global, "LATENCY bit " + std::to_string(kLatencyBit), latency_lsb + kLatencyBit, copies,
            faults);
    }
    h.run_bcs(kTrafficBcs);
  }

  // Upset the low state bit of a tag that waits for its read, which frees it
  // when two copies flip
  if (upset_tag_state && tag_state.found()) {
    int pending = -1;
    for (int bc = 0; bc < kSearchBcs && pending < 0; bc++) {
      for (int tag = 0; tag < harness::kNumTags && pending < 0; tag++) {
        if (waits_for_read(tag_state, tag)) pending = tag;
      }
      if (pending < 0) h.run_bcs(1);
    }
    if (!h.check(pending >= 0, "no tag waited for its read within " + std::to_string(kSearchBcs) + " BCs")) {
      faults++;
    } else {
      upset(h, tag_state, "state of tag " + std::to_string(pending), pending * kTagStateBits, copies, faults);
    }
    h.run_bcs(kTrafficBcs);
  }

  // Trigger unit sites
  if (upset_bcid) upset_bcid_site(h, index, copies, faults);
  if (upset_queue) upset_queue_entry(h, index, copies, faults);
  if (upset_start) upset_tag_start(h, index, copies, faults);
  if (upset_sweep) sweep_trig(h, index, seed, faults);

  // Upset every command, timer and calibration register in turn while traffic runs
  if (upset_command) {
    for (size_t i = 0; i < command_sites.size(); i++) {
      TmrBit& target = command_sites[i];
      if (!target.found()) continue;
      int bit = kCommandSites[i].bit;
      if (bit < 0) bit += target.width();
      upset_moving(h, target, kCommandSites[i].path, bit, copies, faults);
      h.run_bcs(kCommandSpacingBcs);
    }
    h.run_bcs(kTrafficBcs);
  }

  // Upset the timestamp counter, which shifts every later timestamp when two copies flip
  if (upset_timestamp) {
    TmrBit& timestamp = command_sites[1];
    if (timestamp.found()) upset_moving(h, timestamp, "timestamp", kTimestampBit, copies, faults);
    h.run_bcs(kTrafficBcs);
  }

  h.drain();
  int64_t latency = h.read("LATENCY");
  h.progress("LATENCY reads " + std::to_string(latency));
  h.check(latency == kLatency, "LATENCY reads " + std::to_string(latency) + " after the upsets");
  h.check_counters();

  // One copy: nothing may change. Two copies: the run must see the change.
  return conclude(h, copies, faults);
}
