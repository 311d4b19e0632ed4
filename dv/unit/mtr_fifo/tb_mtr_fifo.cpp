// Random push, pop, clear and reset against a reference queue.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vmtr_fifo.h"
#include "verilated.h"

namespace {

constexpr int kDepth = PARAM_DEPTH;
constexpr int kWidth = PARAM_WIDTH;
static_assert(kWidth <= 64, "testbench drives at most 64 data bits");
constexpr uint64_t kDataMask = (kWidth == 64) ? ~0ull : ((1ull << kWidth) - 1);

constexpr uint64_t kCycles = 200000;
constexpr uint64_t kStallLimit = 2000;  // cycles without a pop while the queue holds data

struct Phase {
  double push;
  double pop;
};

// Busy, filling, draining and trickle mixes so that full and empty are both reached often
constexpr Phase kPhases[] = {{0.5, 0.5}, {0.9, 0.2}, {0.2, 0.9}, {1.0, 1.0}, {0.05, 0.05}};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_fifo depth %d width %d seed %u\n", kDepth, kWidth, seed);

  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  auto dut = std::make_unique<Vmtr_fifo>(context.get());

  std::deque<uint64_t> model;
  uint64_t errors = 0, pushes = 0, pops = 0, full_cycles = 0, empty_cycles = 0;
  uint64_t clears = 0, resets = 0, cycle = 0, idle_cycles = 0;
  int phase = 0;

  auto fail = [&](const char* what, uint64_t got, uint64_t expected) {
    if (errors++ < 10) {
      std::printf("FAIL cycle %" PRIu64 " %s: got 0x%" PRIx64 " expected 0x%" PRIx64 "\n", cycle, what,
                  got, expected);
    }
  };

  // RESET
  dut->clk = 0;
  dut->rst_n = 0;
  dut->clear = 0;
  dut->in_valid = 0;
  dut->out_ready = 0;
  dut->eval();
  for (int i = 0; i < 3; ++i) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  // TRAFFIC
  for (; cycle < kCycles && !context->gotFinish(); ++cycle) {
    if (cycle % 5000 == 0) phase = static_cast<int>(rng() % (sizeof(kPhases) / sizeof(kPhases[0])));
    const Phase& mix = kPhases[phase];

    dut->in_valid = coin(rng) < mix.push;
    dut->in_data = rng() & kDataMask;
    dut->out_ready = coin(rng) < mix.pop;
    dut->clear = coin(rng) < 0.001;

    // Asynchronous reset in mid-traffic, held over one edge
    const bool reset = coin(rng) < 0.0005;
    if (reset) {
      dut->rst_n = 0;
      model.clear();
      ++resets;
    }
    dut->eval();

    // Outputs before the edge
    const uint64_t size = model.size();
    if (dut->count != size) fail("count", dut->count, size);
    if (dut->out_valid != (size != 0)) fail("out_valid", dut->out_valid, size != 0);
    if (dut->in_ready != (size < static_cast<uint64_t>(kDepth))) fail("in_ready", dut->in_ready, size < kDepth);
    if (dut->out_valid && size != 0 && dut->out_data != model.front()) fail("out_data", dut->out_data, model.front());

    const bool push = dut->in_valid && dut->in_ready && !reset;
    const bool pop = dut->out_valid && dut->out_ready && !reset;
    full_cycles += size == static_cast<uint64_t>(kDepth);
    empty_cycles += size == 0;

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->rst_n = 1;

    if (dut->clear && !reset) {
      model.clear();
      ++clears;
    } else if (!reset) {
      if (pop) {
        model.pop_front();
        ++pops;
      }
      if (push) {
        model.push_back(dut->in_data & kDataMask);
        ++pushes;
      }
    }

    idle_cycles = (pop || model.empty()) ? 0 : idle_cycles + 1;
    if (idle_cycles > kStallLimit) {
      std::printf("FAIL watchdog at cycle %" PRIu64 "\n", cycle);
      ++errors;
      break;
    }
    if (errors > 10) break;
  }

  dut->final();
  std::printf("pushes %" PRIu64 " pops %" PRIu64 " clears %" PRIu64 " resets %" PRIu64
              " full cycles %" PRIu64 " empty cycles %" PRIu64 "\n",
              pushes, pops, clears, resets, full_cycles, empty_cycles);
  if (full_cycles == 0 || empty_cycles == 0 || clears == 0 || resets == 0) {
    std::printf("FAIL stimulus did not reach full, empty, clear and reset\n");
    ++errors;
  }
  if (errors) {
    std::printf("FAIL mtr_fifo seed %u errors %" PRIu64 "\n", seed, errors);
    return 1;
  }
  std::printf("PASS mtr_fifo depth %d width %d seed %u\n", kDepth, kWidth, seed);
  return 0;
}
