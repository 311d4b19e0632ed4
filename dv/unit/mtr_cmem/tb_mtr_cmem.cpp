// Partition check, write collisions, fault events and the exported bank table of mtr_cmem against
// the spec.

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vmtr_cmem.h"
#include "verilated.h"

namespace {

constexpr int clog2(int n) {
  int w = 0;
  while ((1 << w) < n) ++w;
  return w;
}

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = PARAM_TEN;
constexpr int kWordW = 64 * kLay;
constexpr int kWords32 = kWordW / 32;
constexpr int kDepth = 8 * kAnt * kLay;
constexpr int kAw = clog2(kDepth);
constexpr int kSubs = kDepth >= 8192 ? 32 : 8;
constexpr int kBoundW = kAw + 1;
constexpr int kLayW = clog2(kLay + 1);
constexpr int kSlotW = 8;
constexpr int kPrbW = 9;
constexpr int kMaskW = 4;
constexpr uint64_t kWatchdog = 400000;

constexpr int kElCmem = 3;

using Word = std::vector<uint32_t>;

// Bank requests of one cycle, all idle by default.
struct BankStim {
  bool claim_valid = false;
  int claim_tenant = 0;
  int claim_slot = 0;
  int claim_kind = 0;
  int claim_layers = 0;
  int claim_mask = 0;
  int claim_bundle = 0;
  int claim_prb0 = 0;
  int claim_nprb = 0;
  bool ready_valid = false;
  int ready_tenant = 0;
  int ready_bank = 0;
  bool bind_valid = false;
  int bind_tenant = 0;
  int bind_slot = 0;
  bool rel_valid = false;
  int rel_tenant = 0;
  int rel_bank = 0;
};

// Bits [lsb +: width] of an output port, narrow or wide.
template <typename T>
uint64_t port_bits(const T& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    uint64_t b;
    if constexpr (std::is_integral_v<T>) {
      b = (static_cast<uint64_t>(port) >> bit) & 1;
    } else {
      b = (port[bit / 32] >> (bit % 32)) & 1;
    }
    value |= b << i;
  }
  return value;
}

struct Partition {
  int base[kTen];
  int limit[kTen];
  bool inside(int tenant, int addr) const {
    return addr >= base[tenant] && addr < limit[tenant];
  }
};

// Inputs of one cycle.
struct Stim {
  bool rd_valid = false;
  int rd_tenant = 0;
  int rd_addr = 0;
  bool wr_valid = false;
  int wr_tenant = 0;
  int wr_addr = 0;
  Word wr_data = Word(kWords32, 0);
  unsigned ten_rst = 0;
  BankStim bank;
};

// Registered outputs expected in the next cycle.
struct Expect {
  bool rd_valid = false;
  bool rd_fault = false;
  bool rd_known = false;
  Word rd_data;
  bool wr_fault = false;
  int wr_tenant = 0;
  bool ev_valid = false;
  int ev_tenant = 0;
  int ev_code = 0;
  int ev_info = 0;
  unsigned cnt_rd = 0;
  unsigned cnt_wr = 0;
};

struct Access {
  bool valid = false;
  int tenant = 0;
  int addr = 0;
  Word data;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_cmem ANT %d LAY %d TEN %d seed %u\n", kAnt, kLay, kTen, seed);
  std::mt19937_64 rng(seed);
  auto coin = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  auto random_word = [&]() {
    Word w(kWords32);
    for (auto& v : w) v = static_cast<uint32_t>(rng());
    return w;
  };

  auto dut = std::make_unique<Vmtr_cmem>(context.get());
  uint64_t cycle = 0;
  std::map<std::string, int> errors;
  int error_total = 0;
  std::string phase = "reset";
  auto fail = [&](const std::string& what, long got, long expected) {
    ++errors[phase];
    if (error_total++ < 30) {
      std::printf("FAIL cycle %" PRIu64 " [%s] %s: got %ld expected %ld\n", cycle, phase.c_str(),
                  what.c_str(), got, expected);
    }
  };
  auto check = [&](const std::string& what, long got, long expected) {
    if (got != expected) fail(what, got, expected);
  };

  // SPEC MODEL STATE
  Partition part{};
  std::map<int, Word> mem;           // words with known contents
  std::set<int> dropped;             // known words hit by a dropped write since
  Access rd_s1, wr_s1;
  Expect expect;
  bool pend[kTen] = {};
  int pend_addr[kTen] = {};
  std::map<std::string, long> cover;

  // DRIVE AND CLOCK
  auto drive = [&](const Stim& s) {
    dut->ap_cm_rd_valid = s.rd_valid;
    dut->ap_cm_rd_tenant = s.rd_tenant;
    dut->ap_cm_rd_addr = s.rd_addr;
    dut->flt_cm_wr_valid = s.wr_valid;
    dut->flt_cm_wr_tenant = s.wr_tenant;
    dut->flt_cm_wr_addr = s.wr_addr;
    for (int i = 0; i < kWords32; ++i) dut->flt_cm_wr_data[i] = s.wr_data[i];
    dut->csr_ten_rst = s.ten_rst;
    dut->sch_cm_claim_valid = s.bank.claim_valid;
    dut->sch_cm_claim_tenant = s.bank.claim_tenant;
    dut->sch_cm_claim_slot = s.bank.claim_slot;
    dut->sch_cm_claim_kind = s.bank.claim_kind;
    dut->sch_cm_claim_layers = s.bank.claim_layers;
    dut->sch_cm_claim_mask = s.bank.claim_mask;
    dut->sch_cm_claim_bundle = s.bank.claim_bundle;
    dut->sch_cm_claim_prb0 = s.bank.claim_prb0;
    dut->sch_cm_claim_nprb = s.bank.claim_nprb;
    dut->sch_cm_ready_valid = s.bank.ready_valid;
    dut->sch_cm_ready_tenant = s.bank.ready_tenant;
    dut->sch_cm_ready_bank = s.bank.ready_bank;
    dut->sch_cm_cancel_valid = 0;
    dut->sch_cm_cancel_tenant = 0;
    dut->sch_cm_cancel_bank = 0;
    dut->sch_cm_bind_valid = s.bank.bind_valid;
    dut->sch_cm_bind_tenant = s.bank.bind_tenant;
    dut->sch_cm_bind_slot = s.bank.bind_slot;
    dut->sch_cm_rel_valid = s.bank.rel_valid;
    dut->sch_cm_rel_tenant = s.bank.rel_tenant;
    dut->sch_cm_rel_bank = s.bank.rel_bank;
    uint64_t base = 0, limit = 0;
    const uint64_t bound_mask = (uint64_t(1) << kBoundW) - 1;
    for (int t = 0; t < kTen; ++t) {
      base |= (uint64_t(part.base[t]) & bound_mask) << (kBoundW * t);
      limit |= (uint64_t(part.limit[t]) & bound_mask) << (kBoundW * t);
    }
    dut->csr_host_cmem_base = base;
    dut->csr_host_cmem_limit = limit;
  };

  auto tick = [&]() {
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    ++cycle;
  };

  auto random_stim = [&]() {
    Stim s;
    s.rd_valid = coin(0.5);
    s.rd_tenant = pick(0, kTen - 1);
    s.rd_addr = pick(0, kDepth - 1);
    s.wr_valid = coin(0.5);
    s.wr_tenant = pick(0, kTen - 1);
    s.wr_addr = pick(0, kDepth - 1);
    s.wr_data = random_word();
    s.ten_rst = pick(0, (1 << kTen) - 1);
    return s;
  };

  // ONE CYCLE AGAINST THE MODEL
  // Outputs of the cycle are checked, then the SRAM stage advances. The return value tells the
  // filter side whether its write transferred.
  auto step = [&](const Stim& s) {
    drive(s);
    dut->eval();

    // registered outputs of this cycle
    check("cm_ap_rd_valid", dut->cm_ap_rd_valid, expect.rd_valid);
    if (expect.rd_valid) {
      check("cm_ap_rd_fault", dut->cm_ap_rd_fault, expect.rd_fault);
      bool zero = true, match = true;
      for (int i = 0; i < kWords32; ++i) {
        if (dut->cm_ap_rd_data[i] != 0) zero = false;
        if (expect.rd_known && dut->cm_ap_rd_data[i] != expect.rd_data[i]) match = false;
      }
      if (expect.rd_fault) {
        check("cm_ap_rd_data zero on a fault", zero, 1);
      } else if (expect.rd_known) {
        check("cm_ap_rd_data matches the last legal write", match, 1);
        ++cover["legal reads checked"];
      }
    } else {
      check("cm_ap_rd_fault without a read", dut->cm_ap_rd_fault, 0);
    }
    check("cm_flt_fault", dut->cm_flt_fault, expect.wr_fault);
    if (expect.wr_fault) check("cm_flt_fault_tenant", dut->cm_flt_fault_tenant, expect.wr_tenant);
    check("cm_csr_cnt_rdfault", dut->cm_csr_cnt_rdfault, expect.cnt_rd);
    check("cm_csr_cnt_wrfault", dut->cm_csr_cnt_wrfault, expect.cnt_wr);
    check("cm_csr_ev_valid", dut->cm_csr_ev_valid, expect.ev_valid);
    if (expect.ev_valid) {
      check("cm_csr_ev_tenant", dut->cm_csr_ev_tenant, expect.ev_tenant);
      check("cm_csr_ev_src", dut->cm_csr_ev_src, kElCmem);
      check("cm_csr_ev_code", dut->cm_csr_ev_code, expect.ev_code);
      check("cm_csr_ev_tag", dut->cm_csr_ev_tag, 0);
      check("cm_csr_ev_info", dut->cm_csr_ev_info, expect.ev_info);
    }

    // A write transfers unless a read of this cycle addresses its sub-bank. The filter applies
    // the same rule, so nothing of it is visible here but which writes land and when.
    const bool take = s.wr_valid && !(s.rd_valid && (s.rd_addr % kSubs) == (s.wr_addr % kSubs));
    if (s.wr_valid && !take) ++cover["writes held by a read"];

    // SRAM stage, partition from this cycle
    Expect next;
    next.rd_valid = rd_s1.valid;
    bool rd_fault = false, wr_fault = false;
    if (rd_s1.valid) {
      if (part.inside(rd_s1.tenant, rd_s1.addr)) {
        auto it = mem.find(rd_s1.addr);
        if (it != mem.end()) {
          next.rd_known = true;
          next.rd_data = it->second;
          if (dropped.count(rd_s1.addr)) {
            ++cover["dropped writes read back"];
            dropped.erase(rd_s1.addr);
          }
        }
      } else {
        rd_fault = true;
        next.rd_fault = true;
        next.cnt_rd = 1u << rd_s1.tenant;
        ++cover["read faults"];
      }
    }
    if (wr_s1.valid) {
      if (part.inside(wr_s1.tenant, wr_s1.addr)) {
        mem[wr_s1.addr] = wr_s1.data;
        dropped.erase(wr_s1.addr);
      } else {
        wr_fault = true;
        next.wr_fault = true;
        next.wr_tenant = wr_s1.tenant;
        next.cnt_wr = 1u << wr_s1.tenant;
        if (mem.count(wr_s1.addr)) dropped.insert(wr_s1.addr);
        ++cover["write faults"];
      }
    }

    // fault events and pending write faults
    int pend_pick = -1;
    for (int t = kTen - 1; t >= 0; --t) {
      if (pend[t] && !((s.ten_rst >> t) & 1)) pend_pick = t;
    }
    if (rd_fault) {
      next.ev_valid = true;
      next.ev_tenant = rd_s1.tenant;
      next.ev_code = 0;
      next.ev_info = rd_s1.addr;
    } else if (wr_fault) {
      next.ev_valid = true;
      next.ev_tenant = wr_s1.tenant;
      next.ev_code = 1;
      next.ev_info = wr_s1.addr;
    } else if (pend_pick >= 0) {
      next.ev_valid = true;
      next.ev_tenant = pend_pick;
      next.ev_code = 1;
      next.ev_info = pend_addr[pend_pick];
      ++cover["pending faults reported"];
    }
    for (int t = 0; t < kTen; ++t) {
      if ((s.ten_rst >> t) & 1) {
        if (pend[t]) ++cover["pending faults cleared by soft reset"];
        pend[t] = false;
      } else if (rd_fault && wr_fault && wr_s1.tenant == t) {
        if (pend[t]) {
          ++cover["pending faults merged"];
        } else {
          pend_addr[t] = wr_s1.addr;
        }
        pend[t] = true;
      } else if (!rd_fault && !wr_fault && pend_pick == t) {
        pend[t] = false;
      }
    }

    // requests taken this cycle
    rd_s1 = Access{s.rd_valid, s.rd_tenant, s.rd_addr, Word()};
    wr_s1 = Access{take, s.wr_tenant, s.wr_addr, s.wr_data};
    expect = next;
    tick();
    return take;
  };

  // RESET WITH RANDOM INPUTS
  for (int t = 0; t < kTen; ++t) {
    part.base[t] = pick(0, kDepth);
    part.limit[t] = pick(0, kDepth);
  }
  // A falling rst_n without a clock edge must clear the control state.
  dut->clk = 1;
  dut->rst_n = 1;
  drive(random_stim());
  dut->eval();
  dut->rst_n = 0;
  for (int i = 0; i < 6; ++i) {
    drive(random_stim());
    dut->eval();
    check("cm_ap_rd_valid in reset", dut->cm_ap_rd_valid, 0);
    check("cm_flt_fault in reset", dut->cm_flt_fault, 0);
    check("cm_csr_ev_valid in reset", dut->cm_csr_ev_valid, 0);
    check("cm_sch_bank_ready in reset", port_bits(dut->cm_sch_bank_ready, 0, 2 * kTen), 0);
    check("cm_sch_bank_idle in reset", port_bits(dut->cm_sch_bank_idle, 0, 2 * kTen),
          (1 << (2 * kTen)) - 1);
    tick();
  }
  drive(Stim());
  dut->eval();
  dut->rst_n = 1;

  // PARTITIONS
  // Cut the memory at random points and hand the pieces to tenants. Some tenants get
  // an empty piece, and now and then a disabled tenant keeps a limit below its base.
  auto new_partitions = [&]() {
    std::vector<int> cuts = {0, kDepth};
    for (int i = 0; i < kTen; ++i) cuts.push_back(pick(0, kDepth));
    std::sort(cuts.begin(), cuts.end());
    std::vector<int> order(kTen);
    for (int t = 0; t < kTen; ++t) order[t] = t;
    std::shuffle(order.begin(), order.end(), rng);
    for (int t = 0; t < kTen; ++t) {
      const int piece = order[t] + pick(0, 1);
      part.base[t] = cuts[piece];
      part.limit[t] = cuts[piece + 1];
      if (coin(0.1)) part.limit[t] = part.base[t];
    }
    if (coin(0.15)) {
      const int t = pick(0, kTen - 1);
      part.base[t] = pick(1, kDepth);
      part.limit[t] = pick(0, part.base[t] - 1);
    }
    if (coin(0.1)) {
      for (int t = 0; t < kTen; ++t) part.base[t] = part.limit[t] = 0;
      part.limit[pick(0, kTen - 1)] = kDepth;
    }
  };
  // Addresses near a partition edge half the time.
  auto access_addr = [&](int tenant) {
    const int r = pick(0, 3);
    int a;
    if (r == 0) {
      a = part.base[tenant] + pick(-2, 1);
    } else if (r == 1) {
      a = part.limit[tenant] + pick(-2, 1);
    } else if (r == 2 && part.limit[tenant] > part.base[tenant]) {
      a = pick(part.base[tenant], part.limit[tenant] - 1);
    } else {
      a = pick(0, kDepth - 1);
    }
    return (a % kDepth + kDepth) % kDepth;
  };

  // Filter-side writer that holds its payload until taken.
  Stim writer;
  auto next_write = [&](double rate) {
    writer.wr_valid = coin(rate);
    writer.wr_tenant = pick(0, kTen - 1);
    writer.wr_addr = access_addr(writer.wr_tenant);
    writer.wr_data = random_word();
  };

  // The first cycle after reset has a read and a write.
  phase = "partition";
  new_partitions();
  next_write(1.0);
  const int partition_cycles = 60000;
  for (int i = 0; i < partition_cycles && cycle < kWatchdog; ++i) {
    if (i % 700 == 0) new_partitions();
    if ((i / 3000) % 5 == 4 && coin(0.05)) new_partitions();  // partitions move under traffic
    Stim s;
    s.rd_valid = i == 0 || coin(0.6);
    s.rd_tenant = pick(0, kTen - 1);
    s.rd_addr = access_addr(s.rd_tenant);
    s.wr_valid = writer.wr_valid;
    s.wr_tenant = writer.wr_tenant;
    s.wr_addr = writer.wr_addr;
    s.wr_data = writer.wr_data;
    // bursts of colliding faults exercise the pending flags
    if ((i / 1000) % 4 == 3) {
      s.rd_valid = true;
      s.rd_addr = (s.rd_addr + (s.rd_addr % kSubs == s.wr_addr % kSubs ? 1 : 0)) % kDepth;
      if (part.inside(s.rd_tenant, s.rd_addr)) s.rd_tenant = (s.rd_tenant + 1) % kTen;
    }
    for (int t = 0; t < kTen; ++t) {
      if (coin(0.004)) s.ten_rst |= 1u << t;
    }
    if (step(s) || !s.wr_valid) next_write(0.7);
  }
  // read every known word back by its owner
  for (int t = 0; t < kTen; ++t) {
    for (int a = std::max(part.base[t], 0); a < part.limit[t]; ++a) {
      if (!mem.count(a)) continue;
      Stim s;
      s.rd_valid = true;
      s.rd_tenant = t;
      s.rd_addr = a;
      step(s);
    }
  }
  for (int i = 0; i < 3; ++i) step(Stim());
  for (const char* name : {"legal reads checked", "read faults", "write faults",
                           "dropped writes read back", "writes held by a read",
                           "pending faults reported", "pending faults merged",
                           "pending faults cleared by soft reset"}) {
    std::printf("  %s: %ld\n", name, cover[name]);
    if (cover[name] == 0) fail(std::string("coverage: ") + name, 0, 1);
  }

  // COLLISIONS
  phase = "collision";
  for (int t = 0; t < kTen; ++t) {
    part.base[t] = t * (kDepth / kTen);
    part.limit[t] = (t + 1) * (kDepth / kTen);
  }
  auto owner_addr = [&](int t, int sub) {
    int a = part.base[t] + pick(0, (part.limit[t] - part.base[t]) / kSubs - 2) * kSubs;
    return a - a % kSubs + sub;
  };
  auto settle = [&]() {
    for (int i = 0; i < 3; ++i) step(Stim());
  };
  auto fill = [&](int t, int a) {
    Stim s;
    s.wr_valid = true;
    s.wr_tenant = t;
    s.wr_addr = a;
    s.wr_data = random_word();
    step(s);
  };
  auto read_word = [&](int t, int a) {
    Stim s;
    s.rd_valid = true;
    s.rd_tenant = t;
    s.rd_addr = a;
    step(s);
  };

  // A read and a write on one sub-bank: the read goes and the write waits. A write taken
  // early shows as data of the word read in the next cycle, or as an extra write fault. The
  // colliding read is the owner's, or a faulting read of another tenant that enables no
  // sub-bank, and the write itself is inside or outside its partition.
  for (int rep = 0; rep < 60; ++rep) {
    const int variant = rep % 3;
    const int t = pick(0, kTen - 1);
    const int sub = pick(0, kSubs - 1);
    const int a_rd = owner_addr(t, sub);
    int a_wr = owner_addr(t, sub);
    if (a_wr == a_rd) a_wr = a_rd + kSubs;
    const int stray = (t + pick(1, kTen - 1)) % kTen;
    fill(t, a_rd);
    fill(t, a_wr);
    settle();

    Stim s;
    s.rd_valid = true;
    s.rd_tenant = variant == 1 ? stray : t;
    s.rd_addr = coin(0.5) ? a_rd : a_wr;
    s.wr_valid = true;
    s.wr_tenant = variant == 2 ? stray : t;
    s.wr_addr = a_wr;
    s.wr_data = random_word();
    step(s);

    // The owner reads the word while the write still waits and gets the old data.
    Stim hold = s;
    hold.rd_tenant = t;
    hold.rd_addr = a_wr;
    step(hold);

    // The read stream moves on, the write transfers, and a read of the word in the next cycle
    // returns the new data.
    hold.rd_addr = (a_wr + 1) % kDepth;
    step(hold);
    read_word(t, a_wr);
    settle();

    // A write to another sub-bank is never delayed by a read.
    Stim other;
    other.rd_valid = true;
    other.rd_tenant = pick(0, kTen - 1);
    other.rd_addr = owner_addr(t, sub);
    other.wr_valid = true;
    other.wr_tenant = t;
    other.wr_addr = owner_addr(t, (sub + pick(1, kSubs - 1)) % kSubs);
    other.wr_data = random_word();
    step(other);
    read_word(t, other.wr_addr);
    settle();
  }

  // A read stream that stays on one sub-bank holds the write back, whatever the tenants. The
  // owner reads the word now and then and must see the old data until the stream leaves.
  for (int rep = 0; rep < 4; ++rep) {
    const int t = pick(0, kTen - 1);
    const int sub = pick(0, kSubs - 1);
    Stim w;
    w.wr_valid = true;
    w.wr_tenant = t;
    w.wr_addr = owner_addr(t, sub);
    w.wr_data = random_word();
    fill(t, w.wr_addr);
    settle();
    for (int i = 0; i < 300; ++i) {
      Stim s = w;
      s.rd_valid = true;
      s.rd_tenant = pick(0, kTen - 1);
      s.rd_addr = (sub + kSubs * pick(0, kDepth / kSubs - 1)) % kDepth;
      if (i % 25 == 24) {
        s.rd_tenant = t;
        s.rd_addr = w.wr_addr;
      }
      if (rep == 1) s.ten_rst = 1u << t;
      step(s);
    }
    // the write's own tenant in soft reset with an empty partition does not hold it
    const int keep_base = part.base[t], keep_limit = part.limit[t];
    if (rep == 2) part.limit[t] = part.base[t];
    Stim s = w;
    s.ten_rst = 1u << t;
    s.rd_valid = true;
    s.rd_tenant = t;
    s.rd_addr = (w.wr_addr + 1) % kDepth;
    step(s);
    settle();
    part.base[t] = keep_base;
    part.limit[t] = keep_limit;
    read_word(t, w.wr_addr);
    settle();
  }
  // BANK TABLE EXPORT
  // The answers to claims and binds are formed in the scheduler and tested with the bank table.
  // Here the exported registers must follow one claim, ready, bind and release of a tenant, with
  // every other tenant's entries left as they were.
  phase = "banks";
  {
    const int t = pick(0, kTen - 1);
    const int half = (part.limit[t] - part.base[t]) / 2;
    BankStim claim;
    claim.claim_valid = true;
    claim.claim_tenant = t;
    claim.claim_slot = pick(0, 255);
    claim.claim_kind = pick(0, 3);
    claim.claim_layers = pick(1, kLay);
    claim.claim_mask = pick(1, 15);
    claim.claim_bundle = pick(0, 3);
    claim.claim_prb0 = pick(0, 272);
    claim.claim_nprb = pick(1, 273);

    // entry 2 t + bank of every exported field, against the expected ready and idle bits
    auto check_entry = [&](const std::string& what, int bank, bool ready, bool idle) {
      const int e = 2 * t + bank;
      check(what + " cm_sch_bank_ready", port_bits(dut->cm_sch_bank_ready, e, 1), ready);
      check(what + " cm_sch_bank_idle", port_bits(dut->cm_sch_bank_idle, e, 1), idle);
      check(what + " cm_sch_bank_base", port_bits(dut->cm_sch_bank_base, e * kAw, kAw),
            part.base[t] + (bank ? half : 0));
    };
    auto check_fields = [&](const std::string& what, int bank) {
      const int e = 2 * t + bank;
      check(what + " cm_sch_bank_tag", port_bits(dut->cm_sch_bank_tag, e * kSlotW, kSlotW),
            claim.claim_slot);
      check(what + " cm_sch_bank_kind", port_bits(dut->cm_sch_bank_kind, e * 2, 2),
            claim.claim_kind);
      check(what + " cm_sch_bank_layers", port_bits(dut->cm_sch_bank_layers, e * kLayW, kLayW),
            claim.claim_layers);
      check(what + " cm_sch_bank_mask", port_bits(dut->cm_sch_bank_mask, e * kMaskW, kMaskW),
            claim.claim_mask);
      check(what + " cm_sch_bank_bundle", port_bits(dut->cm_sch_bank_bundle, e * 2, 2),
            claim.claim_bundle);
      check(what + " cm_sch_bank_prb0", port_bits(dut->cm_sch_bank_prb0, e * kPrbW, kPrbW),
            claim.claim_prb0);
      check(what + " cm_sch_bank_nprb", port_bits(dut->cm_sch_bank_nprb, e * kPrbW, kPrbW),
            claim.claim_nprb);
    };
    // no other tenant has a ready or busy bank
    auto check_others = [&](const std::string& what) {
      const unsigned own = 3u << (2 * t);
      const unsigned all = (1u << (2 * kTen)) - 1;
      check(what + " other tenants ready",
            port_bits(dut->cm_sch_bank_ready, 0, 2 * kTen) & ~own, 0);
      check(what + " other tenants idle",
            port_bits(dut->cm_sch_bank_idle, 0, 2 * kTen) & ~own, all & ~own);
    };
    auto bank_step = [&](const BankStim& b) {
      Stim s;
      s.bank = b;
      step(s);
      dut->eval();
    };

    Stim clear;
    clear.ten_rst = (1u << kTen) - 1;
    step(clear);
    dut->eval();
    check_entry("after soft reset, bank 0", 0, false, true);
    check_entry("after soft reset, bank 1", 1, false, true);
    check_others("after soft reset");

    // both empty, so the claim takes bank 0, which is building
    bank_step(claim);
    check_entry("claimed", 0, false, false);
    check_fields("claimed", 0);
    check_entry("claimed, bank 1", 1, false, true);
    check_others("claimed");

    BankStim ready;
    ready.ready_valid = true;
    ready.ready_tenant = t;
    ready.ready_bank = 0;
    bank_step(ready);
    check_entry("ready", 0, true, true);
    check_fields("ready", 0);
    check("ready cm_sch_bank_last", port_bits(dut->cm_sch_bank_last, t, 1), 0);

    BankStim bind;
    bind.bind_valid = true;
    bind.bind_tenant = t;
    bind.bind_slot = claim.claim_slot;
    bank_step(bind);
    check_entry("bound", 0, true, false);
    check_fields("bound", 0);
    check_others("bound");

    // bank 0 is bound, so a second claim takes bank 1, and readying it moves last
    BankStim second = claim;
    second.claim_slot = (claim.claim_slot + 1) & 0xFF;
    bank_step(second);
    check_entry("second claim, bank 1", 1, false, false);
    check("second claim cm_sch_bank_tag",
          port_bits(dut->cm_sch_bank_tag, (2 * t + 1) * kSlotW, kSlotW), second.claim_slot);
    ready.ready_bank = 1;
    bank_step(ready);
    check_entry("second ready, bank 1", 1, true, true);
    check("second ready cm_sch_bank_last", port_bits(dut->cm_sch_bank_last, t, 1), 1);

    BankStim release;
    release.rel_valid = true;
    release.rel_tenant = t;
    release.rel_bank = 0;
    bank_step(release);
    check_entry("released", 0, true, true);
    check_fields("released", 0);
    check_others("released");

    // a soft reset empties both banks again
    Stim reset_one;
    reset_one.ten_rst = 1u << t;
    step(reset_one);
    dut->eval();
    check_entry("soft reset, bank 0", 0, false, true);
    check_entry("soft reset, bank 1", 1, false, true);
  }

  // RESULTS
  if (cycle >= kWatchdog) fail("watchdog", cycle, kWatchdog);
  for (const char* name : {"reset", "partition", "collision", "banks"}) {
    std::printf("%s mtr_cmem %s\n", errors[name] == 0 ? "PASS" : "FAIL", name);
  }
  dut->final();
  if (error_total == 0) {
    std::printf("PASS mtr_cmem\n");
    return 0;
  }
  std::printf("FAIL mtr_cmem (%d errors)\n", error_total);
  return 1;
}
