// Claim, ready, cancel, bind, release and bank starts of the bank table and its answers.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../model/mtr_model.h"
#include "Vmtr_cmem_banks_tb.h"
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
constexpr int kDepth = 8 * kAnt * kLay;
constexpr int kAw = clog2(kDepth);
constexpr int kBoundW = kAw + 1;
constexpr int kLayW = clog2(kLay + 1);
constexpr uint64_t kWatchdog = 200000;

constexpr int kEmpty = mtr::BankTable::EMPTY;
constexpr int kBuilding = mtr::BankTable::BUILDING;
constexpr int kReady = mtr::BankTable::READY;

struct Partition {
  int base[kTen];
  int limit[kTen];
};

// Inputs of one cycle.
struct Stim {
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

// Answers seen in one cycle.
struct Seen {
  bool claim_ok = false;
  int claim_bank = 0;
  int claim_base = 0;
  bool bind_ok = false;
  int bind_bank = 0;
  int bind_base = 0;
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
  std::printf("mtr_cmem_banks ANT %d LAY %d TEN %d seed %u\n", kAnt, kLay, kTen, seed);
  std::mt19937_64 rng(seed);
  auto coin = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };

  auto dut = std::make_unique<Vmtr_cmem_banks_tb>(context.get());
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
  mtr::BankTable banks[kTen];
  std::map<std::string, long> cover;

  auto start_of = [&](int t, int bank) {
    mtr::TenantCfg cfg;
    cfg.cmem_base = part.base[t];
    cfg.cmem_limit = part.limit[t];
    return mtr::BankTable::bank_base(cfg, bank) & ((1 << kAw) - 1);
  };

  // DRIVE AND CLOCK
  auto drive = [&](const Stim& s) {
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

  auto random_stim = [&]() {
    Stim s = claim(pick(0, kTen - 1), pick(0, 255));
    s.claim_valid = coin(0.5);
    s.bind_valid = coin(0.5);
    s.bind_tenant = pick(0, kTen - 1);
    s.bind_slot = pick(0, 255);
    s.rel_valid = coin(0.5);
    s.rel_tenant = pick(0, kTen - 1);
    s.rel_bank = pick(0, 1);
    s.ready_valid = coin(0.5);
    s.ready_tenant = pick(0, kTen - 1);
    s.ready_bank = pick(0, 1);
    s.cancel_valid = coin(0.5);
    s.cancel_tenant = pick(0, kTen - 1);
    s.cancel_bank = pick(0, 1);
    s.ten_rst = pick(0, (1 << kTen) - 1);
    return s;
  };

  // ONE CYCLE AGAINST THE MODEL
  // Bind first, so the claim sees its reference, then release, cancel and ready on the state
  // at the start of the cycle.
  auto step = [&](const Stim& s) {
    Seen seen;
    drive(s);
    dut->eval();

    int start_state[kTen][2];
    for (int t = 0; t < kTen; ++t) {
      for (int b = 0; b < 2; ++b) start_state[t][b] = banks[t].bank[b].state;
    }
    auto in_rst = [&](int t) { return ((s.ten_rst >> t) & 1) != 0; };

    int bind_pick = -1;
    if (s.bind_valid && !in_rst(s.bind_tenant)) bind_pick = banks[s.bind_tenant].bind(s.bind_slot & 0xFF);
    seen.bind_ok = dut->cm_sch_bind_ok;
    seen.bind_bank = dut->cm_sch_bind_bank;
    seen.bind_base = dut->cm_sch_bind_base;
    check("cm_sch_bind_ok", seen.bind_ok, bind_pick >= 0);
    if (bind_pick >= 0) {
      const mtr::BankTable::Entry& e = banks[s.bind_tenant].bank[bind_pick];
      check("cm_sch_bind_bank", seen.bind_bank, bind_pick);
      check("cm_sch_bind_base", seen.bind_base, start_of(s.bind_tenant, bind_pick));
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
    seen.claim_base = dut->cm_sch_claim_base;
    check("cm_sch_claim_ok", seen.claim_ok, claim_pick >= 0);
    if (claim_pick >= 0) {
      check("cm_sch_claim_bank", seen.claim_bank, claim_pick);
      check("cm_sch_claim_base", seen.claim_base, start_of(s.claim_tenant, claim_pick));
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

    tick();
    return seen;
  };

  // RESET UNDER TRAFFIC
  // Random traffic against the model leaves banks ready and referenced. A falling rst_n
  // without a clock edge must then empty every bank, so a bind granted before it is refused.
  for (int t = 0; t < kTen; ++t) {
    part.base[t] = pick(0, kDepth);
    part.limit[t] = pick(0, kDepth);
  }
  dut->rst_n = 0;
  drive(Stim());
  for (int i = 0; i < 3; ++i) tick();
  dut->rst_n = 1;
  step(Stim());
  for (int i = 0; i < 300; ++i) {
    Stim s = random_stim();
    s.ten_rst = coin(0.02) ? 1u << pick(0, kTen - 1) : 0;
    const auto& bt = banks[s.bind_tenant];
    if (bt.bank[0].refs >= 30 || bt.bank[1].refs >= 30) s.bind_valid = false;
    step(s);
  }
  std::vector<Stim> granted;
  for (int t = 0; t < kTen; ++t) {
    for (int b = 0; b < 2; ++b) {
      if (banks[t].bank[b].state != kReady) continue;
      Stim s;
      s.bind_valid = true;
      s.bind_tenant = t;
      s.bind_slot = banks[t].bank[b].tag;
      granted.push_back(s);
    }
  }
  check("ready banks before the reset", granted.empty(), 0);
  if (!granted.empty()) {
    drive(granted[0]);
    dut->eval();
    check("cm_sch_bind_ok before the reset", dut->cm_sch_bind_ok, 1);
  }
  dut->rst_n = 0;
  for (int i = 0; i < 6; ++i) {
    Stim s = granted.empty() ? random_stim() : granted[i % granted.size()];
    drive(s);
    dut->eval();
    check("cm_sch_bind_ok in reset", dut->cm_sch_bind_ok, 0);
    tick();
  }
  for (int t = 0; t < kTen; ++t) banks[t] = mtr::BankTable();
  drive(Stim());
  dut->eval();
  dut->rst_n = 1;

  // The bank starts load in the first cycle after reset, and the scheduler makes no claim or
  // bind in it. From the next cycle every bank is empty and a claim gets bank 0.
  step(Stim());
  {
    Stim s = claim(pick(0, kTen - 1), pick(0, 255));
    s.bind_valid = true;
    s.bind_tenant = (s.claim_tenant + 1) % kTen;
    s.bind_slot = s.claim_slot;
    const Seen seen = step(s);
    check("claim after reset", seen.claim_ok, 1);
    check("claim bank after reset", seen.claim_bank, 0);
    for (int t = 0; t < kTen; ++t) {
      Stim b;
      b.bind_valid = true;
      b.bind_tenant = t;
      b.bind_slot = s.claim_slot;
      check("bind after reset", step(b).bind_ok, 0);
    }
  }

  // BANKS, DIRECTED
  // Expected values here are written from the spec text, and BankTable is checked against them
  // as well as the RTL.
  phase = "directed";
  for (int t = 0; t < kTen; ++t) {
    part.base[t] = t * (kDepth / kTen) + t;
    part.limit[t] = (t + 1) * (kDepth / kTen) - 3 * t;
  }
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

  // bank starts, half the span in for bank 1: a share, the whole memory, an odd span and
  // empty partitions
  {
    const int t = 0;
    const int keep_base = part.base[t], keep_limit = part.limit[t];
    const int cases[][3] = {{keep_base, keep_limit, keep_base + (keep_limit - keep_base) / 2},
                            {0, kDepth, kDepth / 2},
                            {3, 10, 6},
                            {kDepth / 2, kDepth / 2, kDepth / 2},
                            {kDepth / 2, 5, kDepth / 2}};
    for (const auto& c : cases) {
      part.base[t] = c[0];
      part.limit[t] = c[1];
      soft_reset(t);
      const std::string what = "partition " + std::to_string(c[0]) + " to " + std::to_string(c[1]);
      check(what + " bank 0 start", want_claim(what, claim(t, 0), true, 0).claim_base, c[0]);
      check(what + " bank 1 start", want_claim(what, claim(t, 0), true, 1).claim_base, c[2]);
    }
    part.base[t] = keep_base;
    part.limit[t] = keep_limit;
    soft_reset(t);
  }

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
    const int t = 2 % kTen;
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
    const int t = kTen - 1, other = 0;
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
  phase = "random";
  int slot_now[kTen] = {};
  for (int t = 0; t < kTen; ++t) slot_now[t] = pick(0, 255);
  for (int i = 0; i < 40000 && cycle < kWatchdog; ++i) {
    if (i % 2000 == 0) {
      for (int t = 0; t < kTen; ++t) {
        part.base[t] = pick(0, kDepth);
        part.limit[t] = coin(0.8) ? pick(part.base[t], kDepth) : pick(0, kDepth);
      }
      // The host changes a partition only while its tenant is disabled, and the bank starts
      // follow a cycle later, so no request is made in the next cycle.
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
    step(s);
  }
  for (const char* name : {"claims granted", "claims refused", "binds granted"}) {
    std::printf("  %s: %ld\n", name, cover[name]);
    if (cover[name] == 0) fail(std::string("coverage: ") + name, 0, 1);
  }

  // RESULTS
  for (const auto& note : model_notes) std::printf("NOTE model differs from the spec: %s\n", note.c_str());
  if (cycle >= kWatchdog) fail("watchdog", cycle, kWatchdog);
  for (const char* name : {"reset", "directed", "random"}) {
    std::printf("%s mtr_cmem_banks %s\n", errors[name] == 0 ? "PASS" : "FAIL", name);
  }
  dut->final();
  if (error_total == 0) {
    std::printf("PASS mtr_cmem_banks\n");
    return 0;
  }
  std::printf("FAIL mtr_cmem_banks (%d errors)\n", error_total);
  return 1;
}
