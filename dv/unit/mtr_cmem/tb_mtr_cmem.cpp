// Partition check, collisions, fault events and bank table of mtr_cmem against the spec.

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../../model/mtr_model.h"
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
constexpr uint64_t kWatchdog = 400000;
constexpr int kWriteWaitLimit = 2000;

constexpr int kElCmem = 3;
constexpr int kEmpty = mtr::BankTable::EMPTY;
constexpr int kBuilding = mtr::BankTable::BUILDING;
constexpr int kReady = mtr::BankTable::READY;

using Word = std::vector<uint32_t>;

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
  bool claim_valid = false;
  int claim_tenant = 0;
  int claim_slot = 0;
  mtr::Desc claim_desc;
  int claim_bundle = 0;
  bool ready_valid = false;
  int ready_tenant = 0;
  int ready_bank = 0;
  bool cancel_valid = false;
  int cancel_tenant = 0;
  int cancel_bank = 0;
  bool bind_valid = false;
  int bind_tenant = 0;
  int bind_slot = 0;
  bool rel_valid = false;
  int rel_tenant = 0;
  int rel_bank = 0;
  unsigned ten_rst = 0;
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

// Answers seen in one cycle.
struct Seen {
  bool wr_ready = false;
  bool claim_ok = false;
  int claim_bank = 0;
  bool bind_ok = false;
  int bind_bank = 0;
};

// Spec result of a bind, for directed cases.
struct BindWant {
  bool ok;
  int bank;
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
  std::vector<std::string> model_notes;

  // SPEC MODEL STATE
  Partition part{};
  std::map<int, Word> mem;           // words with known contents
  std::set<int> dropped;             // known words hit by a dropped write since
  Access rd_s1, wr_s1;
  Expect expect;
  bool pend[kTen] = {};
  int pend_addr[kTen] = {};
  mtr::BankTable banks[kTen];
  std::map<std::string, long> cover;

  auto tenant_cfg = [&](int t) {
    mtr::TenantCfg cfg;
    cfg.cmem_base = part.base[t];
    cfg.cmem_limit = part.limit[t];
    return cfg;
  };

  // DRIVE AND CLOCK
  auto drive = [&](const Stim& s) {
    dut->ap_cm_rd_valid = s.rd_valid;
    dut->ap_cm_rd_tenant = s.rd_tenant;
    dut->ap_cm_rd_addr = s.rd_addr;
    dut->flt_cm_wr_valid = s.wr_valid;
    dut->flt_cm_wr_tenant = s.wr_tenant;
    dut->flt_cm_wr_addr = s.wr_addr;
    for (int i = 0; i < kWords32; ++i) dut->flt_cm_wr_data[i] = s.wr_data[i];
    dut->sch_cm_claim_valid = s.claim_valid;
    dut->sch_cm_claim_tenant = s.claim_tenant;
    dut->sch_cm_claim_slot = s.claim_slot & 0xFF;
    dut->sch_cm_claim_kind = s.claim_desc.kind & 3;
    dut->sch_cm_claim_layers = s.claim_desc.layers & ((1 << kLayW) - 1);
    dut->sch_cm_claim_mask = s.claim_desc.mask & 15;
    dut->sch_cm_claim_bundle = s.claim_bundle & 3;
    dut->sch_cm_claim_prb0 = s.claim_desc.prb0 & 511;
    dut->sch_cm_claim_nprb = s.claim_desc.nprb & 511;
    dut->sch_cm_ready_valid = s.ready_valid;
    dut->sch_cm_ready_tenant = s.ready_tenant;
    dut->sch_cm_ready_bank = s.ready_bank;
    dut->sch_cm_cancel_valid = s.cancel_valid;
    dut->sch_cm_cancel_tenant = s.cancel_tenant;
    dut->sch_cm_cancel_bank = s.cancel_bank;
    dut->sch_cm_bind_valid = s.bind_valid;
    dut->sch_cm_bind_tenant = s.bind_tenant;
    dut->sch_cm_bind_slot = s.bind_slot & 0xFF;
    dut->sch_cm_rel_valid = s.rel_valid;
    dut->sch_cm_rel_tenant = s.rel_tenant;
    dut->sch_cm_rel_bank = s.rel_bank;
    dut->csr_ten_rst = s.ten_rst;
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
    s.claim_valid = coin(0.5);
    s.bind_valid = coin(0.5);
    s.rel_valid = coin(0.5);
    s.ready_valid = coin(0.5);
    s.cancel_valid = coin(0.5);
    s.ten_rst = pick(0, (1 << kTen) - 1);
    return s;
  };

  // ONE CYCLE AGAINST THE MODEL
  // Outputs of the cycle are checked, then the SRAM stage and the bank table advance.
  auto step = [&](const Stim& s) {
    Seen seen;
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

    // A write transfers unless a read of the same cycle addresses its sub-bank, the rule that
    // mtr_filt applies too. The checker bound to mtr_cmem asserts the design's accept against it,
    // and the SRAM, fault and event checks below see every write that lands.
    seen.wr_ready = !(s.rd_valid && (s.rd_addr % kSubs) == (s.wr_addr % kSubs));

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

    // BANK TABLE
    // Bind first, so the claim sees its reference, then release, cancel and ready
    // on the state at the start of the cycle.
    int start_state[kTen][2];
    for (int t = 0; t < kTen; ++t) {
      for (int b = 0; b < 2; ++b) start_state[t][b] = banks[t].bank[b].state;
    }
    auto in_rst = [&](int t) { return ((s.ten_rst >> t) & 1) != 0; };

    int bind_pick = -1;
    if (s.bind_valid && !in_rst(s.bind_tenant)) bind_pick = banks[s.bind_tenant].bind(s.bind_slot & 0xFF);
    seen.bind_ok = dut->cm_sch_bind_ok;
    seen.bind_bank = dut->cm_sch_bind_bank;
    check("cm_sch_bind_ok", seen.bind_ok, bind_pick >= 0);
    if (bind_pick >= 0) {
      const mtr::BankTable::Entry& e = banks[s.bind_tenant].bank[bind_pick];
      check("cm_sch_bind_bank", seen.bind_bank, bind_pick);
      check("cm_sch_bind_base", dut->cm_sch_bind_base,
            mtr::BankTable::bank_base(tenant_cfg(s.bind_tenant), bind_pick));
      check("cm_sch_bind_kind", dut->cm_sch_bind_kind, e.kind);
      check("cm_sch_bind_layers", dut->cm_sch_bind_layers, e.layers);
      check("cm_sch_bind_mask", dut->cm_sch_bind_mask, e.mask);
      check("cm_sch_bind_bundle", dut->cm_sch_bind_bundle, e.bundle);
      check("cm_sch_bind_prb0", dut->cm_sch_bind_prb0, e.prb0);
      check("cm_sch_bind_nprb", dut->cm_sch_bind_nprb, e.nprb);
      ++cover["binds granted"];
    } else {
      long fields = dut->cm_sch_bind_kind | dut->cm_sch_bind_layers | dut->cm_sch_bind_mask |
                    dut->cm_sch_bind_bundle | dut->cm_sch_bind_prb0 | dut->cm_sch_bind_nprb;
      check("bind answer fields zero when refused", fields, 0);
    }

    int claim_pick = -1;
    if (s.claim_valid && !in_rst(s.claim_tenant)) {
      claim_pick = banks[s.claim_tenant].claim(s.claim_slot & 0xFF, s.claim_desc, s.claim_bundle);
    }
    seen.claim_ok = dut->cm_sch_claim_ok;
    seen.claim_bank = dut->cm_sch_claim_bank;
    check("cm_sch_claim_ok", seen.claim_ok, claim_pick >= 0);
    if (claim_pick >= 0) {
      check("cm_sch_claim_bank", seen.claim_bank, claim_pick);
      check("cm_sch_claim_base", dut->cm_sch_claim_base,
            mtr::BankTable::bank_base(tenant_cfg(s.claim_tenant), claim_pick));
      ++cover["claims granted"];
    } else if (s.claim_valid) {
      ++cover["claims refused"];
    }

    if (s.rel_valid && !in_rst(s.rel_tenant)) banks[s.rel_tenant].release(s.rel_bank);
    const bool cancel_on = s.cancel_valid && !in_rst(s.cancel_tenant) &&
                           start_state[s.cancel_tenant][s.cancel_bank] == kBuilding;
    const bool ready_on = s.ready_valid && !in_rst(s.ready_tenant) &&
                          start_state[s.ready_tenant][s.ready_bank] == kBuilding &&
                          !(cancel_on && s.cancel_tenant == s.ready_tenant &&
                            s.cancel_bank == s.ready_bank);
    if (cancel_on) banks[s.cancel_tenant].cancel(s.cancel_bank);
    if (ready_on) banks[s.ready_tenant].ready(s.ready_bank);
    for (int t = 0; t < kTen; ++t) {
      if (in_rst(t)) banks[t].reset();
    }

    // requests taken this cycle
    rd_s1 = Access{s.rd_valid, s.rd_tenant, s.rd_addr, Word()};
    wr_s1 = Access{s.wr_valid && seen.wr_ready, s.wr_tenant, s.wr_addr, s.wr_data};
    expect = next;
    tick();
    return seen;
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
  int write_wait = 0;
  auto next_write = [&](double rate) {
    writer.wr_valid = coin(rate);
    writer.wr_tenant = pick(0, kTen - 1);
    writer.wr_addr = access_addr(writer.wr_tenant);
    writer.wr_data = random_word();
  };

  phase = "partition";
  new_partitions();
  next_write(0.7);
  const int partition_cycles = 60000;
  for (int i = 0; i < partition_cycles && cycle < kWatchdog; ++i) {
    if (i % 700 == 0) new_partitions();
    if ((i / 3000) % 5 == 4 && coin(0.05)) new_partitions();  // partitions move under traffic
    Stim s;
    s.rd_valid = coin(0.6);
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
    const Seen seen = step(s);
    if (s.wr_valid && seen.wr_ready) {
      write_wait = 0;
      next_write(0.7);
    } else if (s.wr_valid && ++write_wait > kWriteWaitLimit) {
      fail("write waits too long", write_wait, kWriteWaitLimit);
      write_wait = 0;
      next_write(0.7);
    } else if (!s.wr_valid) {
      next_write(0.7);
    }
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
                           "dropped writes read back", "pending faults reported",
                           "pending faults merged", "pending faults cleared by soft reset"}) {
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
    return s.wr_data;
  };
  auto read_word = [&](int t, int a) {
    Stim s;
    s.rd_valid = true;
    s.rd_tenant = t;
    s.rd_addr = a;
    step(s);
  };
  for (int rep = 0; rep < 50; ++rep) {
    const int t = pick(0, kTen - 1);
    const int sub = pick(0, kSubs - 1);
    const int a_rd = owner_addr(t, sub);
    int a_wr = owner_addr(t, sub);
    if (a_wr == a_rd) a_wr = a_rd + kSubs;
    fill(t, a_rd);
    fill(t, a_wr);
    settle();

    // read and write on one sub-bank: the read goes, the write waits one cycle.
    // Half the time the read is of the written word itself and returns the old data.
    Stim s;
    s.rd_valid = true;
    s.rd_tenant = t;
    s.rd_addr = coin(0.5) ? a_rd : a_wr;
    s.wr_valid = true;
    s.wr_tenant = t;
    s.wr_addr = a_wr;
    s.wr_data = random_word();
    step(s);
    // the read stream moves on, the write transfers, and a read of the word in the
    // next cycle returns the new data
    Stim hold = s;
    hold.rd_addr = (a_wr + 1) % kDepth;
    step(hold);
    read_word(t, a_wr);
    settle();

    // write to another sub-bank is never delayed by a read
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

  // a read stream that stays on one sub-bank holds the write back, whatever the tenants
  for (int rep = 0; rep < 4; ++rep) {
    const int t = pick(0, kTen - 1);
    const int sub = pick(0, kSubs - 1);
    Stim w;
    w.wr_valid = true;
    w.wr_tenant = t;
    w.wr_addr = owner_addr(t, sub);
    w.wr_data = random_word();
    int waited = 0;
    for (int i = 0; i < 300; ++i) {
      Stim s = w;
      s.rd_valid = true;
      s.rd_tenant = pick(0, kTen - 1);
      s.rd_addr = (sub + kSubs * pick(0, kDepth / kSubs - 1)) % kDepth;
      if (rep == 1) s.ten_rst = 1u << t;
      if (step(s).wr_ready) break;
      ++waited;
    }
    check("write held for the whole read stream", waited, 300);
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

  // BANKS, DIRECTED
  // Expected values here are written from the spec text, and BankTable is checked
  // against them as well as the RTL.
  phase = "bank directed";
  for (int t = 0; t < kTen; ++t) {
    part.base[t] = t * (kDepth / kTen) + t;
    part.limit[t] = (t + 1) * (kDepth / kTen) - 3 * t;
  }
  auto claim = [&](int t, int slot) {
    Stim s;
    s.claim_valid = true;
    s.claim_tenant = t;
    s.claim_slot = slot;
    s.claim_desc.kind = pick(0, 3);
    s.claim_desc.layers = pick(0, (1 << kLayW) - 1);
    s.claim_desc.mask = pick(0, 15);
    s.claim_desc.prb0 = pick(0, 511);
    s.claim_desc.nprb = pick(0, 511);
    s.claim_bundle = pick(0, 3);
    return s;
  };
  auto want_claim = [&](const std::string& what, const Stim& s, bool ok, int bank) {
    mtr::BankTable copy = banks[s.claim_tenant];
    int model = -1;
    if (!((s.ten_rst >> s.claim_tenant) & 1)) {
      if (s.bind_valid && s.bind_tenant == s.claim_tenant) copy.bind(s.bind_slot & 0xFF);
      model = copy.claim(s.claim_slot & 0xFF, s.claim_desc, s.claim_bundle);
    }
    if (model != (ok ? bank : -1)) {
      model_notes.push_back(what + ": BankTable gives " + std::to_string(model));
    }
    const Seen seen = step(s);
    check(what + " claim ok", seen.claim_ok, ok);
    if (ok) check(what + " claim bank", seen.claim_bank, bank);
    return seen;
  };
  auto want_bind = [&](const std::string& what, int t, int slot, BindWant want) {
    mtr::BankTable copy = banks[t];
    const int model = copy.bind(slot & 0xFF);
    if (model != (want.ok ? want.bank : -1)) {
      model_notes.push_back(what + ": BankTable gives " + std::to_string(model));
    }
    Stim s;
    s.bind_valid = true;
    s.bind_tenant = t;
    s.bind_slot = slot;
    const Seen seen = step(s);
    check(what + " bind ok", seen.bind_ok, want.ok);
    if (want.ok) check(what + " bind bank", seen.bind_bank, want.bank);
  };
  auto ready = [&](int t, int b) {
    Stim s;
    s.ready_valid = true;
    s.ready_tenant = t;
    s.ready_bank = b;
    step(s);
  };
  auto cancel = [&](int t, int b) {
    Stim s;
    s.cancel_valid = true;
    s.cancel_tenant = t;
    s.cancel_bank = b;
    step(s);
  };
  auto release = [&](int t, int b) {
    Stim s;
    s.rel_valid = true;
    s.rel_tenant = t;
    s.rel_bank = b;
    step(s);
  };
  auto soft_reset = [&](int t) {
    Stim s;
    s.ten_rst = 1u << t;
    step(s);
  };
  auto check_state = [&](const std::string& what, int t, int b, int state, int refs) {
    check(what + " BankTable state", banks[t].bank[b].state, state);
    check(what + " BankTable refs", banks[t].bank[b].refs, refs);
  };
  for (int t = 0; t < kTen; ++t) soft_reset(t);

  // wrap-around of the slot tags
  {
    const int t = 1;
    want_claim("both empty", claim(t, 250), true, 0);
    ready(t, 0);
    want_claim("one ready", claim(t, 3), true, 1);
    want_bind("tag 250 building 3, slot 1", t, 1, {true, 0});
    ready(t, 1);
    want_bind("tags 250 and 3, slot 1", t, 1, {true, 0});
    want_bind("tags 250 and 3, slot 5", t, 5, {true, 1});
    want_bind("tags 250 and 3, slot 3", t, 3, {true, 1});
    want_bind("tags 250 and 3, slot 2", t, 2, {true, 0});
    want_bind("tags 250 and 3, slot 249", t, 249, {false, 0});
    want_bind("tags 250 and 3, slot 250", t, 250, {true, 0});
    want_bind("tags 250 and 3, slot 121", t, 121, {true, 1});
    want_bind("tags 250 and 3, slot 122", t, 122, {true, 1});
    want_bind("tags 250 and 3, slot 130", t, 130, {true, 1});
    want_bind("tags 250 and 3, slot 131", t, 131, {false, 0});
    check_state("after binds", t, 0, kReady, 4);
    check_state("after binds", t, 1, kReady, 5);
    want_claim("both referenced", claim(t, 7), false, 0);
    for (int i = 0; i < 5; ++i) release(t, 1);
    release(t, 1);  // ignored at zero
    check_state("extra release", t, 1, kReady, 0);
    want_claim("one referenced", claim(t, 8), true, 1);
    for (int i = 0; i < 4; ++i) release(t, 0);
    ready(t, 1);
    // both ready and free: tags 250 and 8, bank 1 is the newer, the claim takes bank 0
    want_claim("both ready, not the newer", claim(t, 9), true, 0);
    want_claim("one building one ready", claim(t, 10), true, 1);
    want_claim("both building", claim(t, 11), false, 0);
    cancel(t, 0);
    cancel(t, 0);  // ignored once empty
    ready(t, 0);   // ignored, not building
    check_state("cancel", t, 0, kEmpty, 0);
    want_bind("only building", t, 11, {false, 0});
    ready(t, 1);
    want_bind("one ready tag 10", t, 11, {true, 1});
    // a bind and a claim of one tenant in one cycle: the bound bank is not free
    {
      Stim s = claim(t, 12);
      s.bind_valid = true;
      s.bind_tenant = t;
      s.bind_slot = 12;
      release(t, 1);
      want_claim("claim beside a bind", s, true, 0);
      check_state("claim beside a bind", t, 1, kReady, 1);
      Stim r = claim(t, 13);
      r.bind_valid = true;
      r.bind_tenant = t;
      r.bind_slot = 13;
      r.rel_valid = true;
      r.rel_tenant = t;
      r.rel_bank = 1;
      want_claim("bind and release of one bank, claim refused", r, false, 0);
      check_state("bind and release of one bank", t, 1, kReady, 1);
    }
  }

  // equal tags and tags half the space apart fall back to the bank readied last
  {
    const int t = 2;
    soft_reset(t);
    want_claim("tie, both empty", claim(t, 40), true, 0);
    want_claim("tie, one building", claim(t, 40), true, 1);
    ready(t, 1);
    ready(t, 0);
    want_bind("equal tags, bank 0 readied last", t, 41, {true, 0});
    release(t, 0);
    want_claim("equal tags, claim the older", claim(t, 168), true, 1);
    ready(t, 1);
    want_bind("tags 40 and 168, bank 1 readied last", t, 168, {true, 1});
    want_bind("tags 40 and 168, slot 100", t, 100, {true, 0});
    release(t, 1);
    release(t, 0);
    want_claim("tags 128 apart, bank 1 readied last", claim(t, 60), true, 0);
    ready(t, 0);
    Stim beside = claim(t, 61);
    beside.bind_valid = true;
    beside.bind_tenant = t;
    beside.bind_slot = 61;
    want_claim("claim beside a bind of the older bank", beside, true, 1);

    // a ready and a cancel of one bank in one cycle leave it empty
    soft_reset(t);
    want_claim("after reset", claim(t, 50), true, 0);
    Stim s;
    s.ready_valid = true;
    s.ready_tenant = t;
    s.ready_bank = 0;
    s.cancel_valid = true;
    s.cancel_tenant = t;
    s.cancel_bank = 0;
    step(s);
    check_state("ready and cancel", t, 0, kEmpty, 0);
    want_bind("ready and cancel", t, 50, {false, 0});
  }

  // soft reset empties one tenant and refuses its claim and bind in that cycle
  {
    const int t = 3, other = 0;
    soft_reset(other);
    for (int u : {t, other}) {
      want_claim("before reset", claim(u, 20), true, 0);
      ready(u, 0);
      want_bind("before reset", u, 20, {true, 0});
    }
    Stim s = claim(t, 21);
    s.bind_valid = true;
    s.bind_tenant = t;
    s.bind_slot = 21;
    s.ready_valid = true;
    s.ready_tenant = t;
    s.ready_bank = 0;
    s.ten_rst = 1u << t;
    const Seen seen = want_claim("claim in the reset cycle", s, false, 0);
    check("bind in the reset cycle", seen.bind_ok, 0);
    check_state("reset", t, 0, kEmpty, 0);
    want_bind("after reset", t, 21, {false, 0});
    want_bind("other tenant keeps its bank", other, 21, {true, 0});
    want_claim("after reset", claim(t, 22), true, 0);
    // every tenant sees only its own banks
    for (int u = 0; u < kTen; ++u) soft_reset(u);
    want_claim("tenant 0 claims", claim(0, 30), true, 0);
    ready(0, 0);
    for (int u = 1; u < kTen; ++u) want_bind("no bank of tenant 0", u, 30, {false, 0});
    want_bind("tenant 0 binds", 0, 30, {true, 0});
  }

  // BANKS, RANDOM
  phase = "bank random";
  int slot_now[kTen] = {};
  for (int t = 0; t < kTen; ++t) slot_now[t] = pick(0, 255);
  for (int i = 0; i < 40000 && cycle < kWatchdog; ++i) {
    if (i % 2000 == 0) {
      for (int t = 0; t < kTen; ++t) {
        part.base[t] = pick(0, kDepth);
        part.limit[t] = coin(0.8) ? pick(part.base[t], kDepth) : pick(0, kDepth);
      }
      // The host changes a partition only while its tenant is disabled, so no request
      // follows in the next cycle.
      step(Stim{});
    }
    Stim s;
    auto near_slot = [&](int t) {
      return coin(0.1) ? pick(0, 255) : (slot_now[t] + pick(-6, 6)) & 0xFF;
    };
    if (coin(0.3)) {
      s = claim(pick(0, kTen - 1), 0);
      s.claim_slot = near_slot(s.claim_tenant);
    }
    if (coin(0.4)) {
      s.bind_valid = true;
      s.bind_tenant = pick(0, kTen - 1);
      s.bind_slot = near_slot(s.bind_tenant);
      // keep references inside the 5-bit count
      const auto& bt = banks[s.bind_tenant];
      if (bt.bank[0].refs >= 30 || bt.bank[1].refs >= 30) s.bind_valid = false;
    }
    if (coin(0.45)) {
      s.rel_valid = true;
      s.rel_tenant = pick(0, kTen - 1);
      s.rel_bank = pick(0, 1);
    }
    if (coin(0.35)) {
      s.ready_valid = true;
      s.ready_tenant = pick(0, kTen - 1);
      s.ready_bank = pick(0, 1);
    }
    if (coin(0.08)) {
      s.cancel_valid = true;
      s.cancel_tenant = pick(0, kTen - 1);
      s.cancel_bank = pick(0, 1);
    }
    for (int t = 0; t < kTen; ++t) {
      if (coin(0.003)) s.ten_rst |= 1u << t;
      if (coin(0.02)) slot_now[t] = (slot_now[t] + 1) & 0xFF;
    }
    if (coin(0.2)) {
      s.rd_valid = true;
      s.rd_tenant = pick(0, kTen - 1);
      s.rd_addr = pick(0, kDepth - 1);
    }
    step(s);
  }
  for (const char* name : {"claims granted", "claims refused", "binds granted"}) {
    std::printf("  %s: %ld\n", name, cover[name]);
    if (cover[name] == 0) fail(std::string("coverage: ") + name, 0, 1);
  }

  // RESULTS
  for (const auto& note : model_notes) std::printf("NOTE model differs from the spec: %s\n", note.c_str());
  if (cycle >= kWatchdog) fail("watchdog", cycle, kWatchdog);
  for (const char* name : {"reset", "partition", "collision", "bank directed", "bank random"}) {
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
