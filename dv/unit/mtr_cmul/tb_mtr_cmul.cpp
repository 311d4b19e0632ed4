// Random operands, corner values and pipeline stalls against exact integer products.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vmtr_cmul.h"
#include "verilated.h"

namespace {

constexpr int kAw = PARAM_AW;
constexpr int kBw = PARAM_BW;
constexpr int kPw = kAw + kBw + 1;
static_assert(kPw <= 64, "testbench reads at most 64 product bits");
constexpr int kLatency = 2;
constexpr uint64_t kCycles = 100000;

uint64_t mask(int width) { return (width == 64) ? ~0ull : ((1ull << width) - 1); }

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = 1ull << (width - 1);
  value &= mask(width);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// Uniform values with the two extremes drawn often
int64_t draw(std::mt19937_64& rng, int width) {
  const int64_t lo = -(1ll << (width - 1));
  const int64_t hi = (1ll << (width - 1)) - 1;
  switch (rng() % 8) {
    case 0: return lo;
    case 1: return hi;
    default: return sign_extend(rng(), width);
  }
}

struct Product {
  int64_t re;
  int64_t im;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_cmul aw %d bw %d seed %u\n", kAw, kBw, seed);

  std::mt19937_64 rng(seed);
  auto dut = std::make_unique<Vmtr_cmul>(context.get());

  // Products in flight, oldest first, advanced on enabled edges only
  std::deque<Product> pipe;
  uint64_t errors = 0, checked = 0, cycle = 0;

  dut->clk = 0;
  dut->en = 0;
  dut->eval();

  for (; cycle < kCycles && !context->gotFinish(); ++cycle) {
    const int64_t ar = draw(rng, kAw), ai = draw(rng, kAw);
    const int64_t br = draw(rng, kBw), bi = draw(rng, kBw);
    const bool conj = rng() & 1;
    const bool en = (rng() % 4) != 0;

    dut->a_re = ar & mask(kAw);
    dut->a_im = ai & mask(kAw);
    dut->b_re = br & mask(kBw);
    dut->b_im = bi & mask(kBw);
    dut->conj_b = conj;
    dut->en = en;
    dut->eval();

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;

    if (!en) continue;
    const int64_t bi_signed = conj ? -bi : bi;
    pipe.push_back({ar * br - ai * bi_signed, ar * bi_signed + ai * br});
    if (pipe.size() < static_cast<size_t>(kLatency)) continue;

    const Product expected = pipe.front();
    pipe.pop_front();
    const int64_t got_re = sign_extend(dut->p_re, kPw);
    const int64_t got_im = sign_extend(dut->p_im, kPw);
    ++checked;
    if (got_re != expected.re || got_im != expected.im) {
      if (errors++ < 10) {
        std::printf("FAIL cycle %" PRIu64 " got (%" PRId64 ", %" PRId64 ") expected (%" PRId64 ", %" PRId64 ")\n",
                    cycle, got_re, got_im, expected.re, expected.im);
      }
    }
  }

  dut->final();
  std::printf("checked %" PRIu64 " products\n", checked);
  if (errors || checked == 0) {
    std::printf("FAIL mtr_cmul seed %u errors %" PRIu64 "\n", seed, errors);
    return 1;
  }
  std::printf("PASS mtr_cmul aw %d bw %d seed %u\n", kAw, kBw, seed);
  return 0;
}
