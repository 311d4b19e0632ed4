// Random accesses to either RAM wrapper against an array model, with the read latency and hold rules.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <vector>

#include "verilated.h"

#ifdef SRAM_1R1W
#include "Vmtr_sram_1r1w.h"
using Dut = Vmtr_sram_1r1w;
#else
#include "Vmtr_sram_1rw.h"
using Dut = Vmtr_sram_1rw;
#endif

namespace {

constexpr int kDepth = PARAM_DEPTH;
constexpr int kWidth = PARAM_WIDTH;
static_assert(kWidth <= 64, "testbench drives at most 64 data bits");
constexpr uint64_t kDataMask = (kWidth == 64) ? ~0ull : ((1ull << kWidth) - 1);
constexpr uint64_t kCycles = 100000;

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
#ifdef SRAM_1R1W
  std::printf("mtr_sram_1r1w depth %d width %d seed %u\n", kDepth, kWidth, seed);
#else
  std::printf("mtr_sram_1rw depth %d width %d seed %u\n", kDepth, kWidth, seed);
#endif

  std::mt19937_64 rng(seed);
  auto dut = std::make_unique<Dut>(context.get());

  // The array starts unknown, so only written words and reads of them are checked
  std::vector<uint64_t> model(kDepth, 0);
  std::vector<bool> written(kDepth, false);
  bool expect_known = false;
  uint64_t expect = 0, errors = 0, reads = 0, holds = 0, collisions = 0, cycle = 0;

  dut->clk = 0;
  dut->eval();

  for (; cycle < kCycles && !context->gotFinish(); ++cycle) {
    // A narrow window of addresses now and then makes read and write meet often
    const uint32_t window = (cycle / 1000) % 2 ? 4 : kDepth;
    const uint32_t read_addr = rng() % window;
    const uint32_t write_addr = rng() % window;
    const uint64_t data = rng() & kDataMask;
#ifdef SRAM_1R1W
    const bool write = rng() % 2;
    const bool read = rng() % 3 != 0;
    dut->we = write;
    dut->waddr = write_addr;
    dut->wdata = data;
    dut->re = read;
    dut->raddr = read_addr;
    collisions += write && read && write_addr == read_addr && written[read_addr];
#else
    const bool enable = rng() % 4 != 0;
    const bool write = enable && rng() % 2;
    const bool read = enable && !write;
    dut->ce = enable;
    dut->we = enable ? write : (rng() & 1);
    dut->addr = write ? write_addr : read_addr;
    dut->wdata = data;
#endif
    dut->eval();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();

    // Read data is the word before this edge's write, and holds when no read is made
    if (read) {
      expect_known = written[read_addr];
      expect = model[read_addr];
      ++reads;
    } else {
      ++holds;
    }
    if (write) {
      model[write_addr] = data;
      written[write_addr] = true;
    }
    if (expect_known && (dut->rdata & kDataMask) != expect) {
      if (errors++ < 10) {
        std::printf("FAIL cycle %" PRIu64 " rdata 0x%" PRIx64 " expected 0x%" PRIx64 "\n", cycle,
                    static_cast<uint64_t>(dut->rdata), expect);
      }
    }
  }

  dut->final();
  std::printf("reads %" PRIu64 " holds %" PRIu64 " collisions %" PRIu64 "\n", reads, holds, collisions);
#ifdef SRAM_1R1W
  if (collisions == 0) {
    std::printf("FAIL no read met a write to the same address\n");
    ++errors;
  }
#endif
  if (errors) {
    std::printf("FAIL seed %u errors %" PRIu64 "\n", seed, errors);
    return 1;
  }
  std::printf("PASS depth %d width %d seed %u\n", kDepth, kWidth, seed);
  return 0;
}
