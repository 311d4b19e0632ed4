// Directed and random groups through mtr_ldl, checked bit-exact against the reference model.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vmtr_ldl.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = 4;
constexpr int kTenW = 2;
constexpr int kGroupBudget = 256;
constexpr uint64_t kWatchdog = 4000;

// GROUP CASES
struct Case {
  std::string name;
  mtr::CMat h;
  unsigned mask = 0xF;
  int layers = kLay;
  uint32_t rho = 0;
  uint32_t floor = 0;
  int tenant = 0;
  int jid = 0;
  int group = 0;
  bool expect_floor = false;
  // expected
  mtr::GramOut gram;
  mtr::LdlOut ldl;
};

mtr::Sizes sizes() { return mtr::Sizes{kAnt, kLay, kTen}; }

// Job settings that travel with the tag, distinct per group so a mix-up shows.
uint32_t job_power(const Case& c) { return 0x9E3779B9u * static_cast<uint32_t>(c.group + 1) ^ static_cast<uint32_t>(c.jid); }
uint32_t job_thr(const Case& c) { return 0x85EBCA6Bu * static_cast<uint32_t>(c.group + 3) + static_cast<uint32_t>(c.tenant); }

mtr::CMat zero_h() { return mtr::CMat(static_cast<size_t>(kAnt) * kLay); }

mtr::CMat rayleigh_h(mtr::Rng& rng, double scale) {
  return mtr::quantize16(mtr::rayleigh(rng, kAnt, kLay), scale);
}

// BIT ACCESS ON VERILATOR WIDE SIGNALS
template <typename W>
void set_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int pos = lsb + b;
    const uint32_t bit = 1u << (pos % 32);
    if ((value >> b) & 1) {
      wide[pos / 32] |= bit;
    } else {
      wide[pos / 32] &= ~bit;
    }
  }
}

template <typename W>
int64_t get_signed(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int pos = lsb + b;
    value |= static_cast<uint64_t>((wide[pos / 32] >> (pos % 32)) & 1) << b;
  }
  const uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vmtr_ldl> dut;
  uint64_t cycle = 0;
  int errors = 0;

  void fail(const std::string& what) {
    if (errors < 20) std::printf("FAIL cycle %" PRIu64 " %s\n", cycle, what.c_str());
    ++errors;
  }
};

void drive_case(Vmtr_ldl& dut, const Case& c) {
  const int n = kLay;
  int index = 0;
  for (int i = 0; i < n; ++i) {
    for (int j = i; j < n; ++j) {
      const mtr::CInt& e = c.gram.g[i * n + j];
      set_bits(dut.gr_ldl_gram, 48 * index, 24, static_cast<uint64_t>(e.re));
      set_bits(dut.gr_ldl_gram, 48 * index + 24, 24, static_cast<uint64_t>(e.im));
      ++index;
    }
  }
  dut.gr_ldl_exp = c.gram.exp;
  dut.gr_ldl_rho = static_cast<uint32_t>(c.gram.nrho);
  dut.gr_ldl_floor = static_cast<uint32_t>(c.gram.nfloor);
  dut.gr_ldl_tenant = c.tenant;
  dut.gr_ldl_jid = c.jid;
  dut.gr_ldl_group = c.group;
  dut.gr_ldl_lastg = (c.group & 1);
  dut.gr_ldl_kind = c.group & 3;
  dut.gr_ldl_layers = c.layers;
  dut.gr_ldl_mask = c.mask;
  dut.gr_ldl_bank = c.jid & 1;
  dut.gr_ldl_base = (c.group * 25) & ((8 * kAnt * kLay) - 1);
  dut.gr_ldl_hslot = c.group & 3;
  dut.gr_ldl_ngroups = (c.group + 1) & 0xFF;
  dut.gr_ldl_zf_power = job_power(c);
  dut.gr_ldl_auto_thr = job_thr(c);
  dut.gr_ldl_admm_budget = (c.group * 7 + c.jid) & 0xFF;
}

void check_beat(Bench& b, const Case& c, int row) {
  Vmtr_ldl& dut = *b.dut;
  const mtr::LdlOut& l = c.ldl;
  const std::string tag = c.name + " row " + std::to_string(row);
  if (static_cast<int>(dut.ldl_flt_row) != row) b.fail(tag + " row index " + std::to_string(dut.ldl_flt_row));
  if (dut.ldl_flt_last != (row == kLay - 1)) b.fail(tag + " last flag");
  for (int col = 0; col < kLay; ++col) {
    const int64_t re = get_signed(dut.ldl_flt_linv, 48 * col, 24);
    const int64_t im = get_signed(dut.ldl_flt_linv, 48 * col + 24, 24);
    const mtr::CInt& e = l.linv[row * kLay + col];
    if (re != e.re || im != e.im) {
      char text[160];
      std::snprintf(text, sizeof text, " linv[%d] got (%" PRId64 ",%" PRId64 ") want (%" PRId64 ",%" PRId64 ")", col,
                    re, im, e.re, e.im);
      b.fail(tag + text);
    }
  }
  auto expect = [&](const char* field, int64_t got, int64_t want) {
    if (got != want) {
      char text[160];
      std::snprintf(text, sizeof text, " %s got %" PRId64 " want %" PRId64, field, got, want);
      b.fail(tag + text);
    }
  };
  expect("dinv_mant", dut.ldl_flt_dinv_mant, l.dinv[row]);
  expect("dinv_exp", dut.ldl_flt_dinv_exp, l.dinv_exp[row]);
  expect("pivot", dut.ldl_flt_pivot, l.pivot[row]);
  expect("delta", dut.ldl_flt_delta, l.delta[row]);
  expect("exp", dut.ldl_flt_exp, l.exp);
  expect("rho", dut.ldl_flt_rho, l.nrho);
  expect("minpiv", dut.ldl_flt_minpiv, l.min_pivot);
  expect("floor", dut.ldl_flt_floor, l.floor_hit ? 1 : 0);
  expect("tenant", dut.ldl_flt_tenant, c.tenant);
  expect("jid", dut.ldl_flt_jid, c.jid);
  expect("group", dut.ldl_flt_group, c.group);
  expect("lastg", dut.ldl_flt_lastg, c.group & 1);
  expect("kind", dut.ldl_flt_kind, c.group & 3);
  expect("layers", dut.ldl_flt_layers, c.layers);
  expect("mask", dut.ldl_flt_mask, c.mask);
  expect("bank", dut.ldl_flt_bank, c.jid & 1);
  expect("base", dut.ldl_flt_base, (c.group * 25) & ((8 * kAnt * kLay) - 1));
  expect("hslot", dut.ldl_flt_hslot, c.group & 3);
  expect("ngroups", dut.ldl_flt_ngroups, (c.group + 1) & 0xFF);
  expect("zf_power", dut.ldl_flt_zf_power, job_power(c));
  expect("auto_thr", dut.ldl_flt_auto_thr, job_thr(c));
  expect("admm_budget", dut.ldl_flt_admm_budget, (c.group * 7 + c.jid) & 0xFF);
  expect("drop", dut.ldl_flt_drop, 0);
}

// Runs the cases in order. ready_pct is the chance of flt_ldl_ready per cycle, gap_pct the chance
// of holding the next group back. Returns the largest load-to-load interval seen.
uint64_t run_cases(Bench& b, mtr::Rng& rng, std::deque<Case> cases, int ready_pct, int gap_pct,
                   int floors_expected[kTen]) {
  Vmtr_ldl& dut = *b.dut;
  std::deque<Case> pending = cases;
  std::deque<Case> inflight;
  int row = 0;
  uint64_t last_load = 0, max_interval = 0, idle = 0;
  bool seen_load = false;
  int floors_seen[kTen] = {0, 0, 0, 0};
  int events_seen = 0, events_expected = 0;
  for (const Case& c : cases) {
    if (c.ldl.floor_hit) ++events_expected;
  }
  bool offer = false;

  while ((!pending.empty() || !inflight.empty()) && b.errors < 20) {
    dut.clk = 0;
    if (!offer && !pending.empty() && static_cast<int>(rng.below(100)) >= gap_pct) offer = true;
    dut.gr_ldl_valid = offer && !pending.empty();
    if (dut.gr_ldl_valid) drive_case(dut, pending.front());
    dut.flt_ldl_ready = static_cast<int>(rng.below(100)) < ready_pct;
    dut.eval();

    // SAMPLE BEFORE THE EDGE
    if (dut.gr_ldl_valid && dut.ldl_gr_ready) {
      if (seen_load && b.cycle - last_load > max_interval) max_interval = b.cycle - last_load;
      seen_load = true;
      last_load = b.cycle;
      inflight.push_back(pending.front());
      pending.pop_front();
      offer = false;
    }
    if (dut.ldl_flt_valid && dut.flt_ldl_ready) {
      if (inflight.empty()) {
        b.fail("beat with no group in flight");
      } else {
        check_beat(b, inflight.front(), row);
        ++row;
        if (row == kLay) {
          row = 0;
          inflight.pop_front();
        }
      }
      idle = 0;
    } else if (++idle > kWatchdog) {
      b.fail("watchdog, no beat for " + std::to_string(kWatchdog) + " cycles");
      break;
    }
    for (int t = 0; t < kTen; ++t) {
      if ((dut.ldl_csr_cnt_floor >> t) & 1) ++floors_seen[t];
    }
    if (dut.ldl_csr_ev_valid) {
      ++events_seen;
      if (inflight.empty()) {
        b.fail("floor event with no group in flight");
      } else {
        const Case& c = inflight.front();
        const int info = (c.jid << 11) | (c.ldl.k_first << 5) | c.ldl.n_floor;
        if (!c.ldl.floor_hit) b.fail(c.name + " floor event for a group that is not floored");
        if (dut.ldl_csr_ev_src != 2 || dut.ldl_csr_ev_code != 0 ||
            static_cast<int>(dut.ldl_csr_ev_tenant) != c.tenant ||
            static_cast<int>(dut.ldl_csr_ev_tag) != c.group || static_cast<int>(dut.ldl_csr_ev_info) != info)
          b.fail(c.name + " floor event fields");
        if (dut.ldl_csr_cnt_floor != (1u << c.tenant)) b.fail(c.name + " floor counter pulse not with the event");
      }
    }

    dut.clk = 1;
    dut.eval();
    ++b.cycle;
  }
  for (int t = 0; t < kTen; ++t) {
    if (floors_seen[t] != floors_expected[t])
      b.fail("floor count tenant " + std::to_string(t) + " got " + std::to_string(floors_seen[t]) + " want " +
             std::to_string(floors_expected[t]));
  }
  if (events_seen != events_expected) b.fail("floor events " + std::to_string(events_seen));
  return max_interval;
}

void idle_cycle(Bench& b) {
  Vmtr_ldl& dut = *b.dut;
  dut.clk = 1;
  dut.eval();
  ++b.cycle;
  dut.clk = 0;
  dut.eval();
}

// SOFT RESET
// Offers c, waits mid_cycles after the take (or until beat skip_beats has been taken), then resets the
// tenant for 16 cycles. With offer_drop the group is offered already marked by mtr_gram. Checks that the
// group yields no floor count or event and that its H buffer slot comes back once, unless it already
// sends beats, those after the first cycle of the reset carrying ldl_flt_drop.
void run_reset_case(Bench& b, const Case& c, int mid_cycles, int skip_beats, bool offer_drop) {
  Vmtr_ldl& dut = *b.dut;
  const std::string tag = "reset " + c.name;
  dut.clk = 0;
  dut.gr_ldl_valid = 1;
  dut.gr_ldl_drop = offer_drop;
  drive_case(dut, c);
  dut.flt_ldl_ready = 1;
  dut.eval();
  if (!dut.ldl_gr_ready) b.fail(tag + " not ready for the offer");
  idle_cycle(b);
  dut.gr_ldl_valid = 0;
  dut.gr_ldl_drop = 0;
  int frees = 0, beats = 0, waited = 0, reset_left = -1;
  bool reset_done = false;
  for (uint64_t n = 0; n < kWatchdog && b.errors < 20; ++n) {
    const bool start = !reset_done && reset_left < 0 &&
                       ((skip_beats < 0 && waited >= mid_cycles) || (skip_beats >= 0 && beats >= skip_beats));
    if (start) reset_left = 16;
    dut.csr_ten_rst = start ? (1u << c.tenant) : 0;
    dut.csr_ten_in_rst = (reset_left > 0) ? (1u << c.tenant) : 0;
    dut.flt_ldl_ready = 1;
    dut.eval();
    if (dut.ldl_gr_hb_free) {
      ++frees;
      if (static_cast<int>(dut.ldl_gr_hb_free_slot) != (c.group & 3)) b.fail(tag + " freed the wrong slot");
    }
    if (dut.ldl_flt_valid) {
      // The drop flag is registered, it rises in the cycle after the reset.
      const bool drop_due = reset_left >= 0 && !start;
      if (skip_beats < 0 || static_cast<bool>(dut.ldl_flt_drop) != drop_due)
        b.fail(tag + " beat " + std::to_string(beats) + " drop flag " + std::to_string(dut.ldl_flt_drop));
      ++beats;
    }
    if (dut.ldl_csr_cnt_floor || dut.ldl_csr_ev_valid) b.fail(tag + " floor reported for a dropped group");
    if (reset_left > 0) --reset_left;
    if (reset_left == 0) reset_done = true;
    ++waited;
    idle_cycle(b);
    if (reset_done && dut.ldl_gr_ready && !dut.ldl_flt_valid && !dut.ldl_gr_hb_free && waited > 2) break;
  }
  dut.csr_ten_rst = 0;
  dut.csr_ten_in_rst = 0;
  if (!dut.ldl_gr_ready) b.fail(tag + " still busy after the reset");
  if (skip_beats < 0 && frees != 1) b.fail(tag + " slot freed " + std::to_string(frees) + " times");
  if (skip_beats >= 0 && (frees != 0 || beats != kLay))
    b.fail(tag + " beats " + std::to_string(beats) + " frees " + std::to_string(frees));
}

void finish_case(Case& c) {
  const mtr::Sizes sz = sizes();
  c.gram = mtr::gram(sz, c.h, c.mask, c.layers, c.rho, c.floor);
  c.ldl = mtr::ldl(sz, c.gram, c.layers);
}

}  // namespace

int main(int argc, char** argv) {
  Bench b;
  b.context = std::make_unique<VerilatedContext>();
  b.context->commandArgs(argc, argv);
  const char* seed_arg = b.context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_ldl ant %d lay %d seed %u\n", kAnt, kLay, seed);
  mtr::Rng rng(seed);
  b.dut = std::make_unique<Vmtr_ldl>(b.context.get());
  Vmtr_ldl& dut = *b.dut;

  // RESET
  dut.rst_n = 0;
  dut.gr_ldl_valid = 0;
  dut.gr_ldl_drop = 0;
  dut.csr_ten_rst = 0;
  dut.csr_ten_in_rst = 0;
  dut.flt_ldl_ready = 0;
  for (int i = 0; i < 4; ++i) {
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
  }
  dut.clk = 0;
  dut.eval();
  dut.rst_n = 1;
  dut.eval();

  // DIRECTED CASES
  std::deque<Case> directed;
  int group = 0;
  {
    Case c;
    c.name = "identity";
    c.h = zero_h();
    for (int l = 0; l < kLay && l < kAnt; ++l) c.h[l * kLay + l] = mtr::CInt{3000, 0};
    directed.push_back(c);
  }
  const int layer_set[3] = {1, kLay / 4 > 1 ? kLay / 4 : 2, kLay};
  for (int layers : layer_set) {
    Case c;
    c.name = "rayleigh L" + std::to_string(layers);
    c.h = rayleigh_h(rng, 4000.0);
    c.layers = layers;
    c.rho = 16000000;
    c.floor = 1000;
    directed.push_back(c);
  }
  {
    Case c;
    c.name = "near singular";
    c.h = rayleigh_h(rng, 4000.0);
    for (int a = 0; a < kAnt; ++a) {
      c.h[a * kLay + 1] = c.h[a * kLay + 0];
      if (a == 3) c.h[a * kLay + 1].re += 40;
    }
    c.rho = 1;
    c.floor = 1;
    directed.push_back(c);
  }
  {
    Case c;
    c.name = "two identical users";
    c.h = rayleigh_h(rng, 4000.0);
    for (int a = 0; a < kAnt; ++a) c.h[a * kLay + kLay - 1] = c.h[a * kLay + 0];
    c.rho = 0;
    c.floor = 20000000;
    c.tenant = 2;
    c.jid = 5;
    c.expect_floor = true;
    directed.push_back(c);
  }
  {
    Case c;
    c.name = "masked half";
    c.h = rayleigh_h(rng, 8000.0);
    c.mask = 0x5;
    c.rho = 300000;
    c.floor = 100;
    c.tenant = 1;
    directed.push_back(c);
  }
  {
    Case c;
    c.name = "rho dominant";
    c.h = rayleigh_h(rng, 30.0);
    c.rho = 0xFFFFFFFFu;
    c.floor = 0xFFFFFFFFu;
    c.tenant = 3;
    directed.push_back(c);
  }
  {
    Case c;
    c.name = "all zero";
    c.h = zero_h();
    c.tenant = 3;
    c.expect_floor = true;
    directed.push_back(c);
  }
  {
    Case c;
    c.name = "full scale";
    c.h = zero_h();
    for (auto& e : c.h) e = mtr::CInt{-32768, -32768};
    c.rho = 0xFFFFFFFFu;
    c.floor = 5;
    directed.push_back(c);
  }
  int floors_directed[kTen] = {0, 0, 0, 0};
  for (Case& c : directed) {
    c.group = group++;
    finish_case(c);
    if (c.ldl.floor_hit) ++floors_directed[c.tenant];
    if (c.expect_floor && !c.ldl.floor_hit) b.fail(c.name + ": reference does not hit the floor");
    if (c.expect_floor) {
      int64_t delta = 0;
      for (int64_t d : c.ldl.delta) delta += d;
      if (delta <= 0) b.fail(c.name + ": no delta in the reference");
    }
  }
  uint64_t interval = run_cases(b, rng, directed, 100, 0, floors_directed);
  std::printf("directed: %zu groups, max interval %" PRIu64 " cycles\n", directed.size(), interval);
  if (interval > kGroupBudget) b.fail("directed interval " + std::to_string(interval));

  // RANDOM GROUPS, BACK TO BACK, READY HIGH
  std::deque<Case> random_cases;
  int floors_random[kTen] = {0, 0, 0, 0};
  for (int i = 0; i < 24; ++i) {
    Case c;
    c.name = "random " + std::to_string(i);
    c.h = rayleigh_h(rng, 500.0 + rng.below(12000));
    c.layers = 1 + rng.below(kLay);
    c.mask = 1 + rng.below(15);
    c.rho = static_cast<uint32_t>(rng.next() >> (32 + rng.below(32)));
    c.floor = static_cast<uint32_t>(rng.next() >> (36 + rng.below(28)));
    c.tenant = rng.below(kTen);
    c.jid = rng.below(16);
    c.group = group++ & 0xFF;
    if (rng.below(4) == 0) {
      const int dup = rng.below(kLay);
      for (int a = 0; a < kAnt; ++a) c.h[a * kLay + (dup + 1) % kLay] = c.h[a * kLay + dup];
    }
    finish_case(c);
    if (c.ldl.floor_hit) ++floors_random[c.tenant];
    random_cases.push_back(c);
  }
  interval = run_cases(b, rng, random_cases, 100, 0, floors_random);
  std::printf("back to back: %zu groups, max interval %" PRIu64 " cycles (budget %d)\n", random_cases.size(),
              interval, kGroupBudget);
  if (interval > kGroupBudget) b.fail("back-to-back interval " + std::to_string(interval));

  // SAME GROUPS UNDER BACKPRESSURE AND GAPS
  run_cases(b, rng, random_cases, 60, 30, floors_random);

  // SOFT RESET IN MID-FACTORIZATION, AT THE TAKE AND DURING THE BEATS
  {
    Case floored = directed[5];  // two identical users, tenant 2, floored
    floored.group = 0x41;
    finish_case(floored);
    run_reset_case(b, floored, static_cast<int>(interval / 2), -1, false);
    Case marked = random_cases[0];
    marked.group = 0x42;
    finish_case(marked);
    run_reset_case(b, marked, 0, -1, true);
    Case at_take = random_cases[1];
    at_take.group = 0x43;
    finish_case(at_take);
    run_reset_case(b, at_take, 0, -1, false);
    Case beating = random_cases[2];
    beating.group = 0x44;
    finish_case(beating);
    run_reset_case(b, beating, 0, kLay / 2, false);

    // The next groups of the same tenants come out clean.
    std::deque<Case> after;
    int floors_after[kTen] = {0, 0, 0, 0};
    for (const Case* source : {&floored, &marked, &at_take}) {
      Case c = *source;
      c.name = "after reset " + c.name;
      c.group = group++ & 0xFF;
      finish_case(c);
      if (c.ldl.floor_hit) ++floors_after[c.tenant];
      after.push_back(c);
    }
    run_cases(b, rng, after, 100, 0, floors_after);
    std::printf("soft reset: 4 dropped groups, %zu clean groups after\n", after.size());
  }

  if (b.errors == 0) {
    std::printf("PASS mtr_ldl %" PRIu64 " cycles\n", b.cycle);
    return 0;
  }
  std::printf("FAIL mtr_ldl %d errors\n", b.errors);
  return 1;
}
