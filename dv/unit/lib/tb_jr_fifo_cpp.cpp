// FIFO harness in C++

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vjr_fifo.h"
#include "verilated.h"

namespace {

// Must match the -G values of the file list
constexpr unsigned kDepth = 5;
constexpr unsigned kWidth = 16;
constexpr unsigned kCycles = 20000;
constexpr unsigned kMessagesMax = 10;

struct Checker {
  unsigned errors = 0;
  uint64_t cycle = 0;

  void expect(bool condition, const char* what, unsigned long got, unsigned long expected) {
    if (condition) return;
    errors++;
    if (errors <= kMessagesMax) {
      std::printf("ERROR at cycle %llu: %s got %lu, expected %lu\n",
                  static_cast<unsigned long long>(cycle), what, got, expected);
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vjr_fifo>(context.get());

  // Take the seed from +seed=N
  unsigned seed = 1;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg[0] != '\0') seed = static_cast<unsigned>(std::strtoul(seed_arg + 6, nullptr, 10));
  std::mt19937 random(seed);
  auto percent = [&random](unsigned chance) { return random() % 100 < chance; };
  std::printf("[tb_jr_fifo_cpp] seed %u, depth %u\n", seed, kDepth);

  std::deque<uint32_t> model;
  bool active = false;
  Checker check;
  unsigned pushes = 0, pops = 0, flushes = 0, resets = 0, full_cycles = 0;

  // Power-up reset
  dut->clk_i = 0;
  dut->rst_ni = 1;
  dut->eval();
  dut->rst_ni = 0;
  dut->eval();

  const unsigned push_chances[] = {90, 10, 50, 100};
  const unsigned pop_chances[] = {10, 90, 50, 100};
  for (unsigned phase = 0; phase < 4; phase++) {
    for (unsigned step = 0; step < kCycles / 4; step++) {
      // Drive while the clock is low
      dut->rst_ni = !(step < 2 || percent(1));
      dut->flush_i = percent(2);
      dut->push_valid_i = percent(push_chances[phase]);
      dut->push_data_i = random() & ((1u << kWidth) - 1);
      dut->pop_ready_i = percent(pop_chances[phase]);
      dut->eval();
      if (!dut->rst_ni) {
        model.clear();
        active = false;
        resets++;
      }

      // Compare with the model
      const bool expected_push_ready = active && model.size() < kDepth && !dut->flush_i;
      const bool expected_pop_valid = !model.empty() && !dut->flush_i;
      check.expect(dut->push_ready_o == expected_push_ready, "push_ready", dut->push_ready_o,
                   expected_push_ready);
      check.expect(dut->pop_valid_o == expected_pop_valid, "pop_valid", dut->pop_valid_o,
                   expected_pop_valid);
      check.expect(dut->count_o == model.size(), "count", dut->count_o, model.size());
      if (expected_pop_valid) {
        check.expect(dut->pop_data_o == model.front(), "pop_data", dut->pop_data_o, model.front());
      }
      if (model.size() == kDepth) full_cycles++;

      // Predict the edge
      if (dut->rst_ni) {
        if (dut->flush_i) {
          model.clear();
          flushes++;
        } else {
          if (dut->pop_valid_o && dut->pop_ready_i) {
            model.pop_front();
            pops++;
          }
          if (dut->push_valid_i && dut->push_ready_o) {
            model.push_back(dut->push_data_i);
            pushes++;
          }
        }
        active = true;
      }

      dut->clk_i = 1;
      dut->eval();
      dut->clk_i = 0;
      dut->eval();
      check.cycle++;
      if (context->gotFinish()) break;
    }
    std::printf("[tb_jr_fifo_cpp] phase push %u%% pop %u%% done\n", push_chances[phase],
                pop_chances[phase]);
  }
  dut->final();

  std::printf("[tb_jr_fifo_cpp] %u pushes, %u pops, %u flushes, %u resets, %u full\n", pushes,
              pops, flushes, resets, full_cycles);
  if (full_cycles == 0 || flushes == 0 || resets == 0) {
    std::printf("ERROR: stimulus missed full, flush or reset\n");
    check.errors++;
  }
  if (check.errors != 0) {
    std::printf("tb_jr_fifo_cpp: FAIL, %u errors\n", check.errors);
    return 1;
  }
  std::printf("tb_jr_fifo_cpp: PASS after %llu cycles\n",
              static_cast<unsigned long long>(check.cycle));
  return 0;
}
