// Reciprocal and inverse square root units against the reference model, one input per cycle.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>

#include "verilated.h"
#include "../../model/mtr_model.h"

#ifdef TB_RSQRT
#include "Vmtr_rsqrt.h"
using Dut = Vmtr_rsqrt;
constexpr int kLatency = 8;
constexpr const char* kName = "mtr_rsqrt";
mtr::MantExp reference(uint64_t x) { return mtr::rsqrt(x); }
#else
#include "Vmtr_recip.h"
using Dut = Vmtr_recip;
constexpr int kLatency = 6;
constexpr const char* kName = "mtr_recip";
mtr::MantExp reference(uint64_t x) { return mtr::recip(x); }
#endif

namespace {

constexpr int kInW = PARAM_IN_W;
constexpr uint64_t kCycles = 200000;

uint64_t draw(mtr::Rng& rng) {
  const uint64_t mask = (kInW == 64) ? ~0ull : ((1ull << kInW) - 1);
  switch (rng.below(6)) {
    case 0: return 0;
    case 1: return mask;
    case 2: return 1ull << rng.below(kInW);
    case 3: return (1ull << rng.below(kInW)) - 1;
    default: return (rng.next() >> rng.below(kInW)) & mask;
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("%s in_w %d seed %u\n", kName, kInW, seed);
  mtr::Rng rng(seed);
  auto dut = std::make_unique<Dut>(context.get());

  dut->rst_n = 0;
  dut->in_valid = 0;
  for (int i = 0; i < 4; ++i) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
  dut->clk = 0;
  dut->eval();
  dut->rst_n = 1;
  dut->eval();

  // Inputs in flight: valid flag and value, oldest first
  std::deque<std::pair<bool, uint64_t>> pipe(kLatency, {false, 0});
  uint64_t errors = 0, checked = 0;
  for (uint64_t cycle = 0; cycle < kCycles && errors < 20; ++cycle) {
    dut->clk = 0;
    const bool valid = rng.below(8) != 0;
    const uint64_t x = draw(rng);
    dut->in_valid = valid;
    dut->in_x = x;
    dut->eval();

    // Output of the input sent kLatency cycles ago
    const auto sent = pipe.front();
    pipe.pop_front();
    if (dut->out_valid != sent.first) {
      std::printf("FAIL cycle %" PRIu64 " out_valid %d want %d\n", cycle, dut->out_valid, sent.first);
      ++errors;
    } else if (sent.first) {
      const mtr::MantExp want = reference(sent.second);
      if (static_cast<int64_t>(dut->out_mant) != want.mant || static_cast<int>(dut->out_exp) != want.exp) {
        std::printf("FAIL x %" PRIu64 " got %u/%u want %" PRId64 "/%d\n", sent.second, dut->out_mant,
                    dut->out_exp, want.mant, want.exp);
        ++errors;
      }
      ++checked;
    }
    pipe.push_back({valid, x});

    dut->clk = 1;
    dut->eval();
  }
  if (errors == 0 && checked > 0) {
    std::printf("PASS %s %" PRIu64 " results\n", kName, checked);
    return 0;
  }
  std::printf("FAIL %s %" PRIu64 " errors\n", kName, errors);
  return 1;
}
