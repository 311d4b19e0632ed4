// Random reset pulses between clock edges, checking asynchronous assertion and release on the second edge.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vmtr_rst_sync.h"
#include "verilated.h"

namespace {

constexpr uint64_t kCycles = 20000;
constexpr int kReleaseEdges = 2;

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_rst_sync seed %u\n", seed);

  std::mt19937_64 rng(seed);
  auto dut = std::make_unique<Vmtr_rst_sync>(context.get());
  uint64_t errors = 0, pulses = 0, cycle = 0;
  int edges_since_release = 0;

  auto check = [&](const char* where) {
    const bool expected = dut->arst_n && edges_since_release >= kReleaseEdges;
    if (dut->rst_n_sync != expected && errors++ < 10) {
      std::printf("FAIL cycle %" PRIu64 " %s: rst_n_sync %d expected %d\n", cycle, where, dut->rst_n_sync,
                  expected);
    }
  };

  // Power-up, with a falling edge on the reset so that the flops see it
  dut->clk = 0;
  dut->arst_n = 1;
  dut->eval();
  dut->arst_n = 0;
  dut->eval();
  check("power-up");

  for (; cycle < kCycles && !context->gotFinish(); ++cycle) {
    // Assert or release between edges
    if (rng() % 16 == 0) {
      const bool assert_reset = dut->arst_n;
      dut->arst_n = !assert_reset;
      pulses += assert_reset;
      edges_since_release = 0;
      dut->eval();
      check(assert_reset ? "assertion" : "release");
    }

    dut->clk = 1;
    dut->eval();
    if (dut->arst_n) ++edges_since_release;
    check("edge");
    dut->clk = 0;
    dut->eval();
  }

  dut->final();
  std::printf("reset pulses %" PRIu64 "\n", pulses);
  if (errors || pulses == 0) {
    std::printf("FAIL seed %u errors %" PRIu64 "\n", seed, errors);
    return 1;
  }
  std::printf("PASS mtr_rst_sync seed %u\n", seed);
  return 0;
}
