// Random accesses to either RAM wrapper, behavioral or built from macro models, against an array model.

#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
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
constexpr int kWords = (kWidth + 31) / 32;
constexpr uint64_t kCycles = 100000;

// One RAM word as 32-bit pieces, least significant first, with the bits above kWidth clear
using Word = std::array<uint32_t, kWords>;

Word random_word(std::mt19937_64& rng) {
  Word word;
  for (auto& piece : word) piece = static_cast<uint32_t>(rng());
  if (kWidth % 32) word[kWords - 1] &= (1u << (kWidth % 32)) - 1;
  return word;
}

// Verilator holds up to 64 bits in one integer and wider ports in 32-bit words
template <typename Port>
void drive(Port& port, const Word& word) {
  if constexpr (kWidth > 64) {
    for (int i = 0; i < kWords; ++i) port[i] = word[i];
  } else {
    uint64_t value = word[0];
    if (kWords > 1) value |= static_cast<uint64_t>(word[1]) << 32;
    port = value;
  }
}

template <typename Port>
Word sample(const Port& port) {
  Word word{};
  if constexpr (kWidth > 64) {
    for (int i = 0; i < kWords; ++i) word[i] = port[i];
  } else {
    const uint64_t value = port;
    word[0] = static_cast<uint32_t>(value);
    if (kWords > 1) word[1] = static_cast<uint32_t>(value >> 32);
  }
  return word;
}

std::string hex(const Word& word) {
  std::string text;
  char piece[9];
  for (int i = kWords - 1; i >= 0; --i) {
    std::snprintf(piece, sizeof piece, "%08x", word[i]);
    text += piece;
  }
  return text;
}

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
  std::vector<Word> model(kDepth, Word{});
  std::vector<bool> written(kDepth, false);
  bool expect_known = false;
  Word expect{};
  uint64_t errors = 0, reads = 0, holds = 0, collisions = 0, cycle = 0;

  dut->clk = 0;
  dut->eval();

  for (; cycle < kCycles && !context->gotFinish(); ++cycle) {
    // A narrow window of addresses now and then makes read and write meet often
    const uint32_t window = (cycle / 1000) % 2 ? 4 : kDepth;
    const uint32_t read_addr = rng() % window;
    const uint32_t write_addr = rng() % window;
    const Word data = random_word(rng);
#ifdef SRAM_1R1W
    const bool write = rng() % 2;
    const bool read = rng() % 3 != 0;
    dut->we = write;
    dut->waddr = write_addr;
    drive(dut->wdata, data);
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
    drive(dut->wdata, data);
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
    const Word rdata = sample(dut->rdata);
    if (expect_known && rdata != expect) {
      if (errors++ < 10) {
        std::printf("FAIL cycle %" PRIu64 " rdata 0x%s expected 0x%s\n", cycle, hex(rdata).c_str(),
                    hex(expect).c_str());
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
