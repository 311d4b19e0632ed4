#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "check.h"
#include "mtr_model.h"

using namespace mtr;

// HOST PAGE

// Enabled tenant with its partitions laid out by index, rings of the given size.
static HostTenant host_tenant(int t, int rsv, int rate, int ring) {
  HostTenant h;
  h.enabled = true;
  h.rsv = rsv;
  h.rate = rate;
  h.aing_base = 512 * t;
  h.aing_size = ring;
  h.ling_base = 512 * t;
  h.ling_size = ring;
  h.egr_base = 1024 * t;
  h.egr_size = 1024;
  h.cmem_base = 2048 * t;
  h.cmem_limit = 2048 * (t + 1);
  return h;
}

void test_ring_need() {
  const Sizes sz = full_sizes();
  CHECK(turn_quantum(5700) == 178 && turn_quantum(2850) == 89 && turn_quantum(3744) == 117 &&
            turn_quantum(1600) == 50 && turn_quantum(800) == 25 && turn_quantum(5800) == 181,
        "quanta");
  CHECK(turn_quantum(20) == 1 && turn_quantum(0) == 1 && turn_quantum(63) == 1 && turn_quantum(64) == 2,
        "quantum floor of one");
  CHECK(turn_quantum(65535) == 2047, "largest quantum %d", turn_quantum(65535));

  // Constants at both sizes.
  const Sizes l = layout_sizes();
  CHECK(batch_hold(sz) == 48 && tile_max(sz) == 96 && cost_max(sz) == 144, "full constants");
  CHECK(batch_hold(l) == 48 && tile_max(l) == 192 && cost_max(l) == 240, "layout constants");
  CHECK(ring_fix(sz) == 192 && ring_hold(sz) == 96 && ring_hold(l) == 96, "ring constants");
  CHECK(sz.dlq_depth() == 128, "DL FIFO");

  // Two 100 MHz MMSE tenants at RSV 5,700: 192 + ceil(100 (96 + 192 + 356 + 143) / 256).
  CHECK(ring_need(sz, 100, 178, 356, 2) == 500, "two 100 MHz %d", ring_need(sz, 100, 178, 356, 2));
  // Four 50 MHz tenants at RSV 2,850.
  CHECK(ring_need(sz, 50, 89, 356, 4) == 512, "four 50 MHz %d", ring_need(sz, 50, 89, 356, 4));
  // 100 + 40 + 40 + 20 MHz at RSV 3,744, 1,600, 1,600 and 800.
  const int q[4] = {117, 50, 50, 25}, rate[4] = {100, 40, 40, 20}, want[4] = {720, 425, 425, 312};
  for (int t = 0; t < 4; ++t)
    CHECK(ring_need(sz, rate[t], q[t], 242, 4) == want[t], "mix tenant %d needs %d", t, ring_need(sz, rate[t], q[t], 242, 4));
  // Alone, a tenant needs RING_FIX plus its rate over RING_HOLD.
  CHECK(ring_need(sz, 100, 178, 178, 1) == 192 + 38, "alone %d", ring_need(sz, 100, 178, 178, 1));
  CHECK(ring_need(sz, 0, 1, 4, 4) == 192, "zero rate");

  // Share minimum beside an ADMM carrier at RSV 5,800: 3,744.
  CHECK(share_rsv_min(sz, 100, 181) == 3744, "share minimum %d", share_rsv_min(sz, 100, 181));
  CHECK(share_rsv_min(sz, 100, 0) == 0, "share minimum alone");
  CHECK(share_rsv_min(sz, 128, 100) == 100 << 5, "half rate needs the others' quanta");
}

void test_host_check() {
  const Sizes sz = full_sizes();

  // Two 100 MHz MMSE tenants at RSV 5,700 with 500-entry rings.
  std::vector<HostTenant> two = {host_tenant(0, 5700, 100, 500), host_tenant(1, 5700, 100, 500)};
  HostVerdict v = host_check(sz, two, 11400);
  CHECK(v.ok, "two 100 MHz accepted: %s", v.why.c_str());
  two[1].ling_size = 499;
  CHECK(!host_check(sz, two, 11400).ok, "layer ring one short");
  two[1].ling_size = 500;
  two[0].aing_size = 499;
  CHECK(!host_check(sz, two, 11400).ok, "antenna ring one short");
  two[0].aing_size = 500;

  // Four 50 MHz tenants at 512 entries, 511 refused.
  std::vector<HostTenant> four;
  for (int t = 0; t < 4; ++t) four.push_back(host_tenant(t, 2850, 50, 512));
  v = host_check(sz, four, 11400);
  CHECK(v.ok, "four 50 MHz accepted: %s", v.why.c_str());
  four[3].aing_size = 511;
  CHECK(!host_check(sz, four, 11400).ok, "four 50 MHz, 511 entries");

  // 100 + 40 + 40 + 20 MHz with their ring needs. The 720-entry rings need a layout of their own.
  std::vector<HostTenant> mix = {host_tenant(0, 3744, 100, 720), host_tenant(1, 1600, 40, 425),
                                 host_tenant(2, 1600, 40, 425), host_tenant(3, 800, 20, 312)};
  const int base[4] = {0, 720, 1145, 1570};
  for (int t = 0; t < 4; ++t) mix[t].aing_base = mix[t].ling_base = base[t];
  v = host_check(sz, mix, 11400);
  CHECK(v.ok, "mix accepted: %s", v.why.c_str());
  for (int t = 0; t < 4; ++t) {
    std::vector<HostTenant> short_ring = mix;
    short_ring[t].ling_size -= 1;
    CHECK(!host_check(sz, short_ring, 11400).ok, "mix tenant %d one short", t);
  }

  // MMSE carrier at RATE 100 beside an ADMM carrier at RSV 5,800 and RATE 100: 3,400 fails the
  // share check (100 x 287 > 256 x 106), 3,712 too (100 x 297 > 256 x 116), 3,744 passes.
  std::vector<HostTenant> admm = {host_tenant(0, 5800, 100, 1000), host_tenant(1, 3400, 100, 1000)};
  admm[1].aing_base = admm[1].ling_base = 1000;
  v = host_check(sz, admm, 11400);
  CHECK(!v.ok && v.why.find("share") != std::string::npos, "RSV 3,400 refused: %s", v.why.c_str());
  admm[1].rsv = 3712;
  CHECK(!host_check(sz, admm, 11400).ok, "RSV 3,712 refused");
  admm[1].rsv = 3744;
  v = host_check(sz, admm, 11400);
  CHECK(v.ok, "RSV 3,744 accepted: %s", v.why.c_str());

  // Quanta below BATCH_HOLD / 2 (17, 18, 2 and 9, SQ 46) pass the share check at twice their rate:
  // tenant 3 is refused at RATE 26 (2 x 26 x 46 > 256 x 9) and accepted at 25.
  for (const Sizes& s : {sz, layout_sizes()}) {
    std::vector<HostTenant> small = {host_tenant(0, 544, 47, 600), host_tenant(1, 576, 50, 600),
                                     host_tenant(2, 64, 5, 400), host_tenant(3, 288, 26, 400)};
    for (int t = 0; t < 4; ++t) {
      small[size_t(t)].cmem_base = 64 * t;
      small[size_t(t)].cmem_limit = 64 * (t + 1);
      small[size_t(t)].aing_base = small[size_t(t)].ling_base = t < 2 ? 600 * t : 1200 + 400 * (t - 2);
    }
    v = host_check(s, small, 11400);
    CHECK(!v.ok && v.why.find("tenant 3: share") != std::string::npos, "RATE 26 at Q 9 refused: %s", v.why.c_str());
    small[3].rate = 25;
    v = host_check(s, small, 11400);
    CHECK(v.ok, "RATE 25 at Q 9 accepted: %s", v.why.c_str());
  }
  CHECK(share_factor(sz, 23) == 2 && share_factor(sz, 24) == 1 && share_factor(layout_sizes(), 23) == 2 &&
            share_factor(layout_sizes(), 24) == 1 && share_factor(sz, 1) == 2,
        "share factor");
  // 50 + 40 + 30 + 20 MHz at RSV 1,632, 1,312, 992 and 736 (SQ 146). One symbol of each full carrier
  // (133, 106, 78 and 51 PRBs) fits its reservation, the 20 MHz quantum passes the doubled check at
  // RATE 20 (5,840 <= 5,888) and is refused at RATE 21, which the single check passes.
  for (const Sizes& s : {sz, layout_sizes()}) {
    const bool full = s.ant == 64;
    const int rsv[4] = {1632, 1312, 992, 736}, rate[4] = {50, 40, 30, 20}, prbs[4] = {133, 106, 78, 51};
    const int cost[4] = {full ? 1623 : 1598, full ? 1287 : 1272, full ? 951 : 936, full ? 615 : 612};
    const int ring[4] = {full ? 445 : 613, full ? 397 : 532, full ? 348 : 450, full ? 298 : 365};
    std::vector<HostTenant> carriers;
    int base = 0;
    for (int t = 0; t < 4; ++t) {
      Desc d;
      d.nprb = prbs[t];
      d.mod = MOD_QAM256;
      CHECK(int(job_cost(s, d, TenantCfg())) == cost[t] && cost[t] <= rsv[t], "%d PRBs cost %u at %d antennas",
            prbs[t], job_cost(s, d, TenantCfg()), s.ant);
      CHECK(ring_need(s, rate[t], turn_quantum(rsv[t]), 146, 4) == ring[t], "ring of tenant %d at %d antennas: %d", t,
            s.ant, ring_need(s, rate[t], turn_quantum(rsv[t]), 146, 4));
      carriers.push_back(host_tenant(t, rsv[t], rate[t], ring[t]));
      carriers.back().aing_base = carriers.back().ling_base = base;
      carriers.back().cmem_base = 64 * t;
      carriers.back().cmem_limit = 64 * (t + 1);
      base += ring[t];
    }
    v = host_check(s, carriers, 11400);
    CHECK(v.ok, "50 + 40 + 30 + 20 MHz accepted at %d antennas: %s", s.ant, v.why.c_str());
    carriers[3].rate = 21;
    carriers[3].aing_size = carriers[3].ling_size = 400;
    v = host_check(s, carriers, 11400);
    CHECK(!v.ok && v.why.find("tenant 3: share") != std::string::npos && 21 * 146 <= 256 * 23,
          "RATE 21 at Q 23 refused at %d antennas: %s", s.ant, v.why.c_str());
  }

  // From a quantum of 24 on the single check holds: 50 x (24 + 100) <= 256 x 24 is refused only by it.
  std::vector<HostTenant> edge = {host_tenant(0, 768, 49, 512), host_tenant(1, 3200, 10, 512)};
  CHECK(host_check(sz, edge, 11400).ok && (edge[0].rate = 50, !host_check(sz, edge, 11400).ok), "Q 24 single check");

  // share_rsv_min against a search over every quantum.
  for (const Sizes& s : {sz, layout_sizes()}) {
    for (int rate = 0; rate < 256; rate += 3) {
      for (int others : {0, 1, 25, 46, 100, 356, 2000}) {
        int least = -1;
        for (int q = 1; q <= 2047 && least < 0; ++q) {
          if (int64_t(rate) * (q + others) * share_factor(s, q) <= 256 * int64_t(q)) least = q;
        }
        const int want = least < 0 ? -1 : least == 1 ? 0 : least << kQShift;
        CHECK(share_rsv_min(s, rate, others) == want, "share_rsv_min(%d, %d) = %d, search %d", rate, others,
              share_rsv_min(s, rate, others), want);
      }
    }
  }

  // Enabling a second tenant raises the first one's ring need, so the enable is refused.
  std::vector<HostTenant> grow = {host_tenant(0, 5700, 100, ring_need(sz, 100, 178, 178, 1)),
                                  host_tenant(1, 5700, 100, 500)};
  grow[1].enabled = false;
  v = host_check(sz, grow, 11400);
  CHECK(v.ok, "first tenant alone: %s", v.why.c_str());
  grow[1].enabled = true;
  v = host_check(sz, grow, 11400);
  CHECK(!v.ok && v.why.find("tenant 0") == 0, "enable breaking tenant 0 refused: %s", v.why.c_str());

  // A disabled tenant with admitted jobs still counts: its RSV, quantum and partitions.
  std::vector<HostTenant> live = two;
  live[1].enabled = false;
  live[1].live = true;
  CHECK(host_quanta(live) == std::vector<int>({178, 178}), "live quantum kept");
  live[0].aing_size = 499;
  CHECK(!host_check(sz, live, 11400).ok, "live tenant keeps the ring need");
  live[0].aing_size = 500;
  live[1].live = false;
  live[0].aing_size = 499;
  v = host_check(sz, live, 11400);
  CHECK(v.ok && host_quanta(live) == std::vector<int>({178, 0}), "ended tenant leaves the sums: %s", v.why.c_str());
  live[0].aing_size = 500;
  live[1].live = true;
  live[1].aing_base = 100;
  CHECK(!host_check(sz, live, 11400).ok, "overlap with a live tenant");
  live[1].live = false;
  CHECK(host_check(sz, live, 11400).ok, "overlap with an idle disabled tenant");

  // RSV sum against SYM_CYCLES, after an RSV or a SYM_CYCLES write.
  CHECK(host_check(sz, two, 11400).ok && !host_check(sz, two, 11399).ok, "RSV sum");

  // Partitions inside their memories, no overlap, EGR_SIZE at least 2, CMEM_BASE below CMEM_LIMIT.
  std::vector<HostTenant> part = two;
  part[1].aing_base = 1549;
  CHECK(!host_check(sz, part, 11400).ok, "antenna ring past the memory");
  part[1].aing_base = 1548;
  CHECK(host_check(sz, part, 11400).ok, "antenna ring at the end of the memory");
  part = two;
  part[1].egr_base = 1022;
  CHECK(!host_check(sz, part, 11400).ok, "egress overlap");
  part[1].egr_base = 3072;
  part[1].egr_size = 1024;
  CHECK(host_check(sz, part, 11400).ok, "egress at the end");
  part[1].egr_size = 1026;
  CHECK(!host_check(sz, part, 11400).ok, "egress past the end");
  part[1].egr_size = 1;
  CHECK(!host_check(sz, part, 11400).ok, "EGR_SIZE 1");
  part[1].egr_size = 2;
  CHECK(host_check(sz, part, 11400).ok, "EGR_SIZE 2");
  part = two;
  part[1].cmem_limit = part[1].cmem_base;
  CHECK(!host_check(sz, part, 11400).ok, "empty cmem partition");
  part[1].cmem_limit = 8193;
  CHECK(!host_check(sz, part, 11400).ok, "cmem past the end");
  part[1].cmem_base = 2047;
  part[1].cmem_limit = 4096;
  CHECK(!host_check(sz, part, 11400).ok, "cmem overlap");

  // Nothing enabled: nothing to refuse.
  std::vector<HostTenant> none(4);
  CHECK(host_check(sz, none, 0).ok, "empty page");
}

// A disabled tenant with beats left in its egress: only its egress partition stays in the rules,
// and only its EGR_BASE, EGR_SIZE and RATE stay locked.
void test_host_egress_busy() {
  const Sizes sz = full_sizes();
  std::vector<HostTenant> page = {host_tenant(0, 5700, 100, 500), host_tenant(1, 5700, 100, 500),
                                  host_tenant(2, 2000, 20, 500), host_tenant(3, 2000, 20, 500)};
  for (HostTenant& h : page) h.enabled = false;
  HostTenant& busy = page[1];
  busy.egr_busy = true;
  page[0].enabled = true;

  // TEN_STATUS
  CHECK(ten_status(page) == 0x201, "TEN_STATUS 0x%x with tenant 1 busy only", ten_status(page));
  page[2].live = true;
  CHECK(ten_status(page) == 0x205, "TEN_STATUS 0x%x with tenant 2 live", ten_status(page));
  page[2].live = false;
  busy.enabled = true;
  CHECK(ten_status(page) == 0x203, "TEN_STATUS 0x%x with tenant 1 enabled and busy", ten_status(page));
  busy.enabled = false;
  CHECK(host_quanta(page) == std::vector<int>({178, 0, 0, 0}), "busy tenant left out of the quanta");

  // Locks
  for (int r = HREG_CMEM_BASE; r <= HREG_RATE; ++r) {
    const HostReg reg = HostReg(r);
    const bool egress_term = reg == HREG_EGR_BASE || reg == HREG_EGR_SIZE || reg == HREG_RATE;
    CHECK(host_reg_locked(busy, reg) == egress_term, "register %d of a busy tenant locked %d", r,
          int(host_reg_locked(busy, reg)));
    CHECK(host_reg_locked(page[0], reg), "register %d of an enabled tenant open", r);
    HostTenant live = page[2];
    live.live = true;
    CHECK(host_reg_locked(live, reg), "register %d of a live tenant open", r);
    CHECK(!host_reg_locked(page[2], reg), "register %d of an idle tenant locked", r);
  }

  // RSV sum, share and ring checks without the busy tenant: tenant 2 at RSV 5,700 fits beside tenant
  // 0 only while tenant 1 is out of the sums.
  page[2] = host_tenant(2, 5700, 100, 500);
  HostVerdict v = host_check(sz, page, 11400);
  CHECK(v.ok, "RSV of a busy tenant left out: %s", v.why.c_str());
  busy.live = true;
  CHECK(!host_check(sz, page, 11400).ok, "RSV of a live tenant kept");
  busy.live = false;
  CHECK(host_check(sz, page, 2 * 5700).ok && !host_check(sz, page, 2 * 5700 - 1).ok, "SYM_CYCLES without the busy tenant");

  // Overlaps: cmem and rings may share the busy tenant's entries, egress may not.
  page[2].cmem_base = busy.cmem_base;
  page[2].cmem_limit = busy.cmem_limit;
  page[2].aing_base = page[2].ling_base = busy.aing_base;
  v = host_check(sz, page, 11400);
  CHECK(v.ok, "cmem and rings over a busy tenant's: %s", v.why.c_str());
  page[2].egr_base = busy.egr_base + busy.egr_size - 2;
  v = host_check(sz, page, 11400);
  CHECK(!v.ok && v.why == "tenant 2: egress partition overlaps tenant 1", "egress over a busy tenant's: %s",
        v.why.c_str());
  busy.egr_busy = false;
  CHECK(host_check(sz, page, 11400).ok, "egress over an idle tenant's");
  busy.egr_busy = true;
  page[2].egr_base = busy.egr_base + busy.egr_size;
  CHECK(host_check(sz, page, 11400).ok, "egress next to a busy tenant's");

  // Two busy tenants on one range refuse nothing, since neither is enabled.
  page[2].enabled = false;
  page[2].egr_busy = true;
  page[2].egr_base = busy.egr_base;
  CHECK(host_check(sz, page, 11400).ok, "busy tenants sharing a range");
}

// TURN CREDIT ARBITER

struct Step {
  int tenant;
  bool reserved;
  bool round_end;
  int shift;
  std::vector<int> credit;        // after the choice
};

static ArbInputs inputs(int ten) {
  ArbInputs in;
  in.candidate.assign(size_t(ten), ArbCandidate());
  in.auto_report.assign(size_t(ten), AUTO_NONE);
  in.withhold.assign(size_t(ten), false);
  return in;
}

static ArbCandidate batch(int kind, int nvec, int iter = 1) {
  ArbCandidate c;
  c.valid = true;
  c.kind = kind;
  c.nvec = nvec;
  c.iter = iter;
  return c;
}

// Runs choice points every gap cycles with fixed candidates and compares every choice with steps.
// Credits are compared one cycle after the choice, when its charge shows.
static void expect_steps(const char* name, TurnArbiter& arb, const std::vector<ArbCandidate>& cand, int gap,
                         const std::vector<Step>& steps) {
  const int ten = int(cand.size());
  size_t k = 0;
  for (int c = 0; k < steps.size() && c < gap * int(steps.size() + 2); ++c) {
    ArbInputs in = inputs(ten);
    in.candidate = cand;
    in.choice_point = c % gap == gap - 2;
    const ArbChoice ch = arb.cycle(in);
    if (c % gap == gap - 1) {
      const Step& s = steps[k];
      bool same = true;
      for (int t = 0; t < ten; ++t) same = same && arb.credit(t) == s.credit[size_t(t)];
      CHECK(same, "%s choice %zu: credits %d %d", name, k, arb.credit(0), ten > 1 ? arb.credit(1) : 0);
      ++k;
    }
    if (!in.choice_point) {
      CHECK(ch.tenant < 0, "%s: choice outside a choice point at %d", name, c);
      continue;
    }
    const Step& s = steps[k];
    CHECK(ch.tenant == s.tenant && ch.reserved == s.reserved && ch.round_end == s.round_end &&
              (!s.round_end || ch.shift == s.shift),
          "%s choice %zu: tenant %d reserved %d round end %d shift %d", name, k, ch.tenant, ch.reserved, ch.round_end,
          ch.shift);
  }
  CHECK(k == steps.size(), "%s: %zu of %zu choices", name, k, steps.size());
}

void test_arbiter_traces() {
  const Sizes sz = full_sizes();

  // After reset and the RSV writes every credit is at its quantum and tenant TEN - 1 holds the turn.
  {
    TurnArbiter arb(sz, {5700, 0, 20, 3744});
    CHECK(arb.credit(0) == 178 && arb.credit(1) == 0 && arb.quantum(1) == 1 && arb.credit(2) == 1 &&
              arb.credit(3) == 117 && arb.holder() == 3,
          "state after reset and RSV writes");
    arb.set_rsv(1, 64);
    CHECK(arb.quantum(1) == 2 && arb.credit(1) == 2, "RSV write restarts the credit");
  }

  // RSV 20 alone: quantum one, slack (deficit 0 < 48). The first choice takes the credit of one to
  // -47, and every later choice point ends a round with s = 6 (-47 + 64 > 0, capped at 1).
  {
    TurnArbiter arb(sz, {20});
    expect_steps("RSV 20 alone", arb, {batch(KIND_MMSE, 48)}, 48,
                 {{0, false, false, 0, {-47}}, {0, false, true, 6, {-47}}, {0, false, true, 6, {-47}}});
  }
  // Quantum one with 12-vector batches (charge 39): -38 + (1 << 6) > 0.
  {
    TurnArbiter arb(sz, {40});
    expect_steps("quantum one, short batch", arb, {batch(KIND_MMSE, 12)}, 39,
                 {{0, false, false, 0, {-38}}, {0, false, true, 6, {-38}}, {0, false, true, 6, {-38}}});
  }

  // A small quantum passed over for debt: A at RSV 64 (Q 2), B at RSV 3,200 (Q 100), both slack.
  // B holds the turn while positive, A takes one batch and falls to -46. At the next round end
  // s = 0 (B is positive at once), A rises only to -44 and is passed over while B takes the turn.
  {
    TurnArbiter arb(sz, {64, 3200});
    const std::vector<ArbCandidate> both = {batch(KIND_MMSE, 48), batch(KIND_MMSE, 48)};
    expect_steps("debt", arb, both, 48,
                 {{1, false, false, 0, {2, 52}},
                  {1, false, false, 0, {2, 4}},
                  {1, false, false, 0, {2, -44}},
                  {0, false, false, 0, {-46, -44}},
                  {1, false, true, 0, {-44, 8}},
                  {1, false, false, 0, {-44, -40}},
                  {1, false, true, 0, {-42, 12}}});
    // A is chosen again once the raises at s = 0 bring it above zero: -42 + 2 k > 0 after 22 more
    // round ends, and then only when B's credit runs out.
    int rounds = 0;
    bool chose_a = false;
    for (int c = 0; c < 48 * 200 && !chose_a; ++c) {
      ArbInputs in = inputs(2);
      in.candidate = both;
      in.choice_point = c % 48 == 46;
      const ArbChoice ch = arb.cycle(in);
      if (ch.round_end) ++rounds;
      if (ch.tenant == 0) chose_a = true;
    }
    CHECK(chose_a && rounds == 22, "A chosen after %d round ends", rounds);
  }

  // A reserved choice in the strobe cycle: the credit is charged, the deficit is loaded with R_T.
  {
    TurnArbiter arb(sz, {5700});
    ArbInputs in = inputs(1);
    in.candidate = {batch(KIND_MMSE, 48)};
    in.sym_stb = true;
    arb.cycle(in);                                    // load, offer withheld
    in.sym_stb = false;
    CHECK(arb.deficit(0) == 5700 && !arb.offered(0), "strobe loads the deficit");
    arb.cycle(in);                                    // offer registered, reserved
    CHECK(arb.offered(0) && arb.offered_reserved(0), "reserved offer");
    in.choice_point = true;
    ArbChoice ch = arb.cycle(in);
    CHECK(ch.tenant == 0 && ch.reserved && arb.credit(0) == 178 && arb.deficit(0) == 5652,
          "first choice, credit not yet written %d %d", arb.credit(0), arb.deficit(0));
    in.choice_point = false;
    arb.cycle(in);
    CHECK(arb.credit(0) == 130, "credit written the cycle after the choice %d", arb.credit(0));
    in.choice_point = true;
    in.sym_stb = true;
    ch = arb.cycle(in);
    in.sym_stb = false;
    // The cycle after the strobe finds no offer.
    const ArbChoice after = arb.cycle(in);
    CHECK(after.tenant < 0, "no offer in the cycle after a strobe");
    CHECK(ch.tenant == 0 && ch.reserved && arb.credit(0) == 82 && arb.deficit(0) == 5700,
          "choice in the strobe cycle: credit %d deficit %d", arb.credit(0), arb.deficit(0));
  }

  // Late AUTO charge after the turn has passed on. A at RSV 5,700 (Q 178) runs AUTO batches at K = 8
  // beside B. B takes the first turn down to -14, A then takes 178 - 3 x 48 = 34 with MMSE records and
  // passes the turn at -14 with its fourth batch. That record is ADMM, and its 96 tile ops are charged
  // then as debt (-110), also to the deficit, and A's next offer is withheld once. The round end that
  // follows (s = 0) lifts A to -110 + 178 = 68 only.
  {
    TurnArbiter arb(sz, {5700, 5700});
    ArbInputs in = inputs(2);
    in.candidate = {batch(KIND_AUTO, 48, 8), batch(KIND_MMSE, 48)};
    in.sym_stb = true;
    arb.cycle(in);
    in.sym_stb = false;
    arb.cycle(in);
    CHECK(arb.offered_reserved(0), "AUTO reserved when the deficit covers its tile ops");
    auto choose = [&](AutoReport report) {
      in.choice_point = true;
      const ArbChoice ch = arb.cycle(in);
      in.choice_point = false;
      in.auto_report = {ch.tenant == 0 ? report : AUTO_NONE, AUTO_NONE};
      arb.cycle(in);
      in.auto_report = {AUTO_NONE, AUTO_NONE};
      arb.cycle(in);
      arb.cycle(in);
      return ch;
    };
    ArbChoice ch = choose(AUTO_NONE);
    CHECK(ch.tenant == 1 && !ch.round_end && arb.credit(0) == 178 && arb.credit(1) == 130, "first choice %d %d %d",
          ch.tenant, arb.credit(0), arb.credit(1));
    for (int k = 0; k < 3; ++k) choose(AUTO_NONE);
    CHECK(arb.holder() == 1 && arb.credit(1) == -14 && arb.credit(0) == 178, "B's turn: holder %d credits %d %d",
          arb.holder(), arb.credit(0), arb.credit(1));
    for (int k = 0; k < 3; ++k) {
      ch = choose(AUTO_MMSE);
      CHECK(ch.tenant == 0 && ch.reserved && ch.charge == 48 && !ch.round_end, "AUTO choice charge %d", ch.charge);
    }
    CHECK(arb.credit(0) == 34, "A at 34: %d", arb.credit(0));
    const int deficit = arb.deficit(0);
    in.choice_point = true;
    ch = arb.cycle(in);
    in.choice_point = false;
    CHECK(ch.tenant == 0 && !ch.round_end && arb.deficit(0) == deficit - 48, "turn passes: %d", ch.tenant);
    in.auto_report = {AUTO_ADMM, AUTO_NONE};
    arb.cycle(in);
    CHECK(arb.credit(0) == -14 && arb.deficit(0) == deficit - 144 && !arb.offered(0),
          "late AUTO charge taken: credit %d deficit %d", arb.credit(0), arb.deficit(0));
    in.auto_report = {AUTO_NONE, AUTO_NONE};
    arb.cycle(in);
    CHECK(arb.credit(0) == -110 && arb.offered(0), "late AUTO charge written, offer back: %d", arb.credit(0));
    in.choice_point = true;
    ch = arb.cycle(in);
    in.choice_point = false;
    arb.cycle(in);
    CHECK(ch.tenant == 0 && ch.round_end && ch.shift == 0 && arb.credit(0) == 20 && arb.credit(1) == 164,
          "round end after the debt: %d %d %d", ch.tenant, arb.credit(0), arb.credit(1));
  }

  // A late AUTO charge after a strobe stops the new deficit at zero; a slack AUTO batch's charge
  // withholds no offer and leaves the deficit alone.
  {
    TurnArbiter arb(sz, {200});
    ArbInputs in = inputs(1);
    in.candidate = {batch(KIND_AUTO, 48, 8)};
    in.sym_stb = true;
    arb.cycle(in);
    in.sym_stb = false;
    arb.cycle(in);
    in.choice_point = true;
    ArbChoice ch = arb.cycle(in);
    in.choice_point = false;
    CHECK(ch.tenant == 0 && ch.reserved && arb.deficit(0) == 152, "reserved AUTO at 200: %d", arb.deficit(0));
    arb.set_rsv(0, 50);
    in.sym_stb = true;
    arb.cycle(in);
    in.sym_stb = false;
    in.auto_report = {AUTO_ADMM};
    arb.cycle(in);
    CHECK(arb.deficit(0) == 0 && !arb.offered(0), "deficit stops at zero: %d", arb.deficit(0));
    in.auto_report = {AUTO_NONE};
    arb.cycle(in);
    CHECK(arb.offered(0) && !arb.offered_reserved(0), "slack offer at 0");
    in.choice_point = true;
    ch = arb.cycle(in);
    in.choice_point = false;
    CHECK(ch.tenant == 0 && !ch.reserved, "slack AUTO choice");
    in.auto_report = {AUTO_ADMM};
    arb.cycle(in);
    CHECK(arb.deficit(0) == 0 && arb.offered(0), "slack AUTO charge withholds nothing");
  }

  // Reserved requests first: A slack (RSV 20), B reserved. A never chosen while B requests reserved.
  {
    TurnArbiter arb(sz, {20, 5700});
    ArbInputs in = inputs(2);
    in.candidate = {batch(KIND_MMSE, 48), batch(KIND_MMSE, 48)};
    in.sym_stb = true;
    arb.cycle(in);
    in.sym_stb = false;
    arb.cycle(in);
    int b_count = 0, a_count = 0;
    for (int c = 0; c < 48 * 50; ++c) {
      in.choice_point = c % 48 == 47;
      const ArbChoice ch = arb.cycle(in);
      if (ch.tenant == 1) {
        CHECK(ch.reserved, "B reserved");
        ++b_count;
      }
      if (ch.tenant == 0) ++a_count;
    }
    CHECK(b_count == 50 && a_count == 0, "reserved first: B %d A %d", b_count, a_count);
  }
}

// Random traces: the bounds of the arbitration rules hold whatever the offers.
void test_arbiter_random() {
  for (const Sizes& sz : {full_sizes(), layout_sizes()}) {
    Rng rng(0x7a11 + uint64_t(sz.ant));
    for (int run = 0; run < 20; ++run) {
      const int ten = 1 + rng.below(4);
      std::vector<int> rsv;
      for (int t = 0; t < ten; ++t) rsv.push_back(rng.below(4) == 0 ? rng.below(64) : rng.below(11400 / ten));
      TurnArbiter arb(sz, rsv);
      std::vector<ArbCandidate> cand(static_cast<size_t>(ten));
      std::vector<int> report_in(size_t(ten), -1);
      std::vector<ArbCandidate> registered = cand;
      int next_choice = 2;
      bool ok_range = true, ok_round = true, ok_idle = true, ok_class = true;
      const int cmax = cost_max(sz);
      for (int c = 0; c < 60000; ++c) {
        ArbInputs in = inputs(ten);
        for (int t = 0; t < ten; ++t) {
          if (rng.below(16) == 0) {
            const int kinds[4] = {KIND_MMSE, KIND_ADMM, KIND_AUTO, KIND_ZF};
            cand[size_t(t)] = batch(kinds[rng.below(4)], 12 * (1 + rng.below(4)), 1 + rng.below(8));
            cand[size_t(t)].valid = rng.below(5) != 0;
          }
        }
        in.candidate = cand;
        in.sym_stb = c % 11400 == 100;
        in.choice_point = c >= next_choice;
        for (int t = 0; t < ten; ++t) {
          if (report_in[size_t(t)] == 0) in.auto_report[size_t(t)] = rng.below(2) ? AUTO_ADMM : AUTO_MMSE;
          if (report_in[size_t(t)] >= 0) --report_in[size_t(t)];
          in.withhold[size_t(t)] = rng.below(200) == 0;
        }
        bool any = false, any_reserved = false;
        for (int t = 0; t < ten; ++t) {
          any = any || arb.offered(t);
          any_reserved = any_reserved || (arb.offered(t) && arb.offered_reserved(t));
        }
        const ArbChoice ch = arb.cycle(in);
        if (in.choice_point && any && ch.tenant < 0) ok_idle = false;
        if (ch.tenant >= 0) {
          if (ch.reserved != any_reserved) ok_class = false;
          // The record kind of an AUTO batch is reported before the next choice point.
          if (registered[size_t(ch.tenant)].kind == KIND_AUTO) report_in[size_t(ch.tenant)] = rng.below(3);
          next_choice = c + 5 + rng.below(60);
        }
        registered = cand;
        for (int t = 0; t < ten; ++t) {
          if (arb.credit(t) > arb.quantum(t) || arb.credit(t) < -(cmax - 1)) ok_range = false;
          if (arb.credit(t) >= (1 << (kCreditBits - 1)) || arb.credit(t) < -(1 << (kCreditBits - 1))) ok_range = false;
          if (arb.most_in_round(t) > arb.quantum(t) + cmax - 1) ok_round = false;
        }
      }
      CHECK(ok_range, "credit range, run %d at %d antennas", run, sz.ant);
      CHECK(ok_round, "charge between round ends, run %d at %d antennas", run, sz.ant);
      CHECK(ok_idle, "choice point with an offer and no choice, run %d", run);
      CHECK(ok_class, "reserved class first, run %d", run);
      CHECK(arb.round_ends() > 0, "round ends seen, run %d", run);
    }
  }
}

// RESERVED SHARE

void test_reserved_share() {
  const Sizes sz = full_sizes(), l = layout_sizes();
  // X with ADMM and AUTO load: 2 x 48 + 2 x 96 x 4 + one late AUTO charge per tenant, 4 x 96.
  CHECK(uncharged_bound(sz, true) == 1248, "X full %u", uncharged_bound(sz, true));
  CHECK(uncharged_bound(l, true) == 2400, "X layout %u", uncharged_bound(l, true));
  CHECK(uncharged_bound(sz, false) == 96 && uncharged_bound(l, false) == 96, "X without ADMM load");
  CHECK(reserved_share_floor(sz, 5800, 144, true) == 5800 - 1248, "floor with ADMM load");
  CHECK(reserved_share_floor(sz, 5700, 48, false) == 5700 - 96, "floor MMSE");
  CHECK(reserved_share_floor(l, 2000, 240, true) == 0, "floor below zero");
}

// ARBITRATION AND RING BOUNDS

void test_wait_bound() {
  const Sizes sz = full_sizes(), l = layout_sizes();

  // Largest waits of the arbitration section, k0 above -Q_T, A0 = 2 n TILE_MAX, no strobe.
  struct Row {
    std::vector<int> quanta;
    size_t t;
    uint64_t full, layout;
  };
  const std::vector<Row> rows = {{{178, 178}, 0, 979, 1459},
                                 {{1, 356}, 0, 1335, 1815},
                                 {{89, 89, 89, 89}, 0, 1827, 2883},
                                 {{1, 118, 119, 119}, 0, 2005, 3061}};
  for (const Row& r : rows) {
    CHECK(arb_wait_table(sz, r.quanta, r.t) == r.full, "wait full %llu against %llu",
          (unsigned long long)arb_wait_table(sz, r.quanta, r.t), (unsigned long long)r.full);
    CHECK(arb_wait_table(l, r.quanta, r.t) == r.layout, "wait layout %llu against %llu",
          (unsigned long long)arb_wait_table(l, r.quanta, r.t), (unsigned long long)r.layout);
  }

  // Round ends and the E factor: a positive credit needs none, (-Q_T, 0] one, deeper debt more.
  CHECK(wait_round_ends(5, 10) == 0 && wait_round_ends(0, 10) == 1 && wait_round_ends(-9, 10) == 1 &&
            wait_round_ends(-10, 10) == 2 && wait_round_ends(-143, 1) == 144,
        "round ends");
  WaitStart w;
  w.credit = 1;
  CHECK(arb_wait_bound(sz, {178, 178}, 0, w) == 96 + 178 + 143, "positive credit %llu",
        (unsigned long long)arb_wait_bound(sz, {178, 178}, 0, w));
  w.credit = -47;
  w.tile_ops = 40;
  w.strobes = 1;
  // Q_T = 25, D = 2, E = 3: 96 + 40 + 3 x 117 + 3 x 143 + 1.
  CHECK(arb_wait_bound(sz, {25, 117}, 0, w) == 96 + 40 + 3 * 117 + 3 * 143 + 1, "debt below one quantum %llu",
        (unsigned long long)arb_wait_bound(sz, {25, 117}, 0, w));
  // A tenant that is not counted, or not chosen in the wait, is left out.
  w = WaitStart();
  CHECK(arb_wait_bound(sz, {178, 0, 178}, 0, w) == 96 + 2 * 178 + 143, "uncounted tenant");
  w.chosen = {false, false, false};
  CHECK(arb_wait_bound(sz, {178, 0, 178}, 0, w) == 96, "nobody chosen");
  CHECK(arb_first_op_bound(sz, {178, 178}, 0) == 96 + 384 + 2 * 178 + 143 + 1 + 48, "first op %llu",
        (unsigned long long)arb_first_op_bound(sz, {178, 178}, 0));

  // The UL latency bound takes the arbitration wait when the quanta are given.
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  Desc lat;
  lat.nprb = 1;
  lat.layers = 16;
  lat.mod = MOD_QPSK;
  std::vector<uint64_t> arrive;
  for (int k = 0; k < 12; ++k) arrive.push_back(uint64_t(100 + k));
  LatencyAllowance allow;
  allow.quanta = {178, 178};
  allow.tenant = 1;
  const uint64_t wait = 1 + arb_first_op_bound(sz, allow.quanta, 1);
  std::vector<BatchBound> lb = ul_latency_bound(sz, lat, cfg, arrive, allow);
  CHECK(lb.size() == 1 && lb[0].issued == 111 + wait + 39 && lb[0].out == 111 + wait + 39 + 25 + 4,
        "latency bound with quanta %llu", lb.empty() ? 0ull : (unsigned long long)lb[0].issued);
}

void test_ring_bound() {
  const Sizes sz = full_sizes(), l = layout_sizes();

  // Without own extra the bound rounds up to the host page's ring need.
  const std::vector<int> mix = {117, 50, 50, 25};
  const int rate[4] = {100, 40, 40, 20};
  for (size_t t = 0; t < 4; ++t) {
    const double b = ring_peak_bound(sz, rate[t], mix, t);
    CHECK(int(std::ceil(b)) == ring_need(sz, rate[t], mix[t], 242, 4), "ring bound %zu: %.2f", t, b);
  }
  CHECK(std::fabs(ring_peak_bound(sz, 100, {178, 178}, 0) - (192 + 100.0 * 787 / 256)) < 1e-9, "two 100 MHz");
  // An idle, uncounted tenant enters neither n nor SQ.
  CHECK(ring_peak_bound(sz, 100, {178, 0, 178, 0}, 0) == ring_peak_bound(sz, 100, {178, 178}, 0), "uncounted");

  // 8 antennas and 4 layers: 612 for two 100 MHz tenants; 1,058, 560, 560, 380 for the mix; 681 for
  // four 50 MHz; 485 for four 30 MHz (RSV 2,850); 661, 487, 487, 393 for 50 + 30 + 30 + 20 MHz.
  CHECK(ring_need(l, 100, 178, 356, 2) == 612, "layout two 100 MHz %d", ring_need(l, 100, 178, 356, 2));
  const int layout_mix[4] = {1058, 560, 560, 380};
  for (int t = 0; t < 4; ++t)
    CHECK(ring_need(l, rate[t], mix[size_t(t)], 242, 4) == layout_mix[t], "layout mix %d: %d", t,
          ring_need(l, rate[t], mix[size_t(t)], 242, 4));
  CHECK(ring_need(l, 50, 89, 356, 4) == 681 && ring_need(l, 30, 89, 356, 4) == 485, "layout four tenants");
  const int small_q[4] = {4384 >> 5, 2630 >> 5, 2630 >> 5, 1753 >> 5}, small_rate[4] = {50, 30, 30, 20};
  const int small_need[4] = {661, 487, 487, 393};
  const int small_sum = small_q[0] + small_q[1] + small_q[2] + small_q[3];
  for (int t = 0; t < 4; ++t)
    CHECK(ring_need(l, small_rate[t], small_q[t], small_sum, 4) == small_need[t], "layout 50 + 30 + 30 + 20 %d: %d", t,
          ring_need(l, small_rate[t], small_q[t], small_sum, 4));

  // Own extra ring of the microarchitecture's examples.
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  Desc admm;
  admm.nprb = 273;
  admm.kind = KIND_ADMM;
  admm.iter = 3;
  // ADMM K = 3 beside MMSE, from a full batch without the drain term: 1.75 cycles per vector not
  // carried (52,150 > 46,336), 366 of 3,276 vectors plus 29 for its own slots, 394 in all, 846 entries.
  OwnLoad own = own_load(sz, admm, cfg);
  CHECK(std::fabs(own.cycles_per_vector - 1.75) < 1e-12 && own.slot_tile_ops == 36 && own.symbol_vectors == 3276,
        "ADMM own load %.4f %d", own.cycles_per_vector, own.slot_tile_ops);
  const std::vector<int> admm_mix = {181, 117};
  double extra = own_ring_extra(sz, 100, admm_mix, 0, own);
  CHECK(ring_need(sz, 100, 181, 298, 2) == 452 && ring_need(sz, 100, 117, 298, 2) == 502, "ADMM mix rings");
  CHECK(452 + int(std::ceil(extra)) == 846, "ADMM own extra %.2f", extra);
  CHECK(std::fabs(ring_peak_bound(sz, 100, admm_mix, 0, own) - (192 + 100.0 * 665 / 256 + extra)) < 1e-9,
        "ADMM ring bound");

  // 40 MHz tenants at ADMM K = 8, 11 batches a symbol, without the drain term. A round end can cap the
  // raise of a quantum of 50 beside batches of 144, so the turns count at half a quantum: 442 more,
  // 867 each.
  Desc k8 = admm;
  k8.nprb = 44;
  k8.iter = 8;
  own = own_load(sz, k8, cfg);
  extra = own_ring_extra(sz, 40, mix, 1, own);
  CHECK(own.symbol_vectors == 528 && own.slot_tile_ops == 96 && own.largest_charge == 144 &&
            425 + int(std::ceil(extra)) == 867,
        "ADMM K = 8 own extra %.2f", extra);

  // AUTO at K = 8, budget 3, 106 PRBs at RSV 1,719 (Q 53): 1,287 + 288 tile ops + 144 drain, 1.351
  // cycles per vector. A round end can cap a raise of 53 beside batches of 144, so the turns count at
  // half a quantum and do not carry it (2 x 13,406 > 13,568): 628.4 of 1,272 vectors, and three drain
  // waits of 96 + 12 + 48 cycles, 1,127 each without the other tenants' tile ops.
  Desc autod = admm;
  autod.kind = KIND_AUTO;
  autod.nprb = 106;
  autod.iter = 8;
  cfg.admm_budget = 3;
  own = own_load(sz, autod, cfg);
  const std::vector<int> auto_mix = {117, 53, 53, 25};
  extra = own_ring_extra(sz, 40, auto_mix, 1, own);
  CHECK(std::fabs(40 * own.cycles_per_vector * 248 - 13406) < 1 && own.own_wait == 468 && own.slot_tile_ops == 0 &&
            own.largest_charge == 144 && ring_need(sz, 40, 53, 248, 4) == 425 && 425 + int(std::ceil(extra)) == 1127,
        "AUTO own extra %.2f wait %d", extra, own.own_wait);

  // MMSE carriers need nothing more.
  Desc mmse = admm;
  mmse.kind = KIND_MMSE;
  own = own_load(sz, mmse, cfg);
  CHECK(own_ring_extra(sz, 100, {178, 178}, 0, own) == 0.0, "MMSE no extra");
}

// WAIT BOUND ON A SIMULATED ARRAY

// A small array that follows the issue rules the wait bound rests on: the next batch is chosen when
// no batch waits for its prefetch and the current batch has at most PF_LEAD full ops left, first ops
// are at least SPAN apart and follow the prefetch, and tile ops take the array ahead of full ops,
// TILE_RT after their batch's last full op. Every wait is checked against arb_wait_bound.
namespace {

struct SimBatch {
  int tenant = -1;
  int kind = KIND_MMSE;
  int v = 48;
  int iter = 1;
  int full_left = 0;
  uint64_t prefetched = 0;        // prefetch report cycle
  uint64_t first_op = 0;
  bool admm = false;              // holds an ADMM slot with tile ops to come
};

struct SimTile {
  int tenant = 0;
  int left = 0;
  uint64_t from = 0;
};

struct SimWait {
  bool on = false;
  uint64_t c0 = 0;
  WaitStart start;
  std::vector<bool> chosen;
};

}  // namespace

static void simulate_waits(const Sizes& sz, const std::vector<int>& rsv, const std::vector<int>& kinds, uint64_t seed,
                           int cycles, int strobe_every, uint64_t& checked, uint64_t& worst_margin, bool& ok) {
  const int ten = int(rsv.size());
  Rng rng(seed);
  TurnArbiter arb(sz, rsv);
  std::vector<int> quanta;
  for (int r : rsv) quanta.push_back(turn_quantum(r));
  const int pf_lead = prefetch_cycles(sz, KIND_ADMM) + 4;
  const int span = span_cycles(sz);
  const int pf_time = prefetch_cycles(sz, KIND_ADMM) + 1;

  SimBatch current, committed;
  std::vector<SimTile> tiles;
  std::vector<int> slots(static_cast<size_t>(ten), 0);
  std::vector<ArbCandidate> next(static_cast<size_t>(ten));
  std::vector<bool> ready(static_cast<size_t>(ten), false);
  std::vector<int> auto_slot_report(static_cast<size_t>(ten), 0);  // 1 when the AUTO batch turns out ADMM
  std::vector<SimWait> wait(static_cast<size_t>(ten));
  uint64_t last_first_op = 0;

  auto draw = [&](int t) {
    const int kind = kinds[size_t(t)];
    next[size_t(t)] = batch(kind, 12 * (1 + rng.below(4)), 1 + rng.below(8));
    if (rng.below(3) != 0) next[size_t(t)].nvec = 48;
  };
  for (int t = 0; t < ten; ++t) draw(t);

  for (uint64_t c = 1; c < uint64_t(cycles); ++c) {
    ArbInputs in = inputs(ten);
    in.sym_stb = c % uint64_t(strobe_every) == 0;

    // ARRAY OP
    bool tile_op = false;
    for (SimTile& tl : tiles) {
      if (tl.left > 0 && tl.from <= c) {
        --tl.left;
        tile_op = true;
        break;
      }
    }
    if (!tile_op) {
      if (current.tenant >= 0 && current.full_left > 0) {
        --current.full_left;
      } else if (committed.tenant >= 0 && committed.prefetched < c && c >= last_first_op + uint64_t(span)) {
        if (current.tenant >= 0 && current.admm)
          tiles.push_back(SimTile{current.tenant, int(tile_cycles(sz, current.v, current.iter)), c + 12});
        current = committed;
        current.first_op = c;
        current.full_left = current.v - 1;
        last_first_op = c;
        committed = SimBatch();
      }
    }
    if (current.tenant >= 0 && current.full_left == 0 && current.admm) {
      tiles.push_back(SimTile{current.tenant, int(tile_cycles(sz, current.v, current.iter)), c + 12});
      current.admm = false;
    }
    for (SimTile& tl : tiles) {
      if (tl.left == 0 && tl.from != 0) {
        --slots[size_t(tl.tenant)];
        tl.from = 0;
      }
    }
    tiles.erase(std::remove_if(tiles.begin(), tiles.end(), [](const SimTile& tl) { return tl.left == 0; }),
                tiles.end());

    // AUTO REPORT
    if (committed.tenant >= 0 && committed.kind == KIND_AUTO && committed.prefetched == c) {
      const int t = committed.tenant;
      in.auto_report[size_t(t)] = auto_slot_report[size_t(t)] ? AUTO_ADMM : AUTO_MMSE;
      if (!auto_slot_report[size_t(t)]) {
        --slots[size_t(t)];
        committed.admm = false;
      }
    }

    // CANDIDATES
    for (int t = 0; t < ten; ++t) {
      if (!ready[size_t(t)] && rng.below(24) == 0) ready[size_t(t)] = true;
      const int kind = next[size_t(t)].kind;
      const bool slot_ok = kind == KIND_ADMM ? slots[size_t(t)] < 2 : kind == KIND_ZF || slots[size_t(t)] == 0;
      in.candidate[size_t(t)] = next[size_t(t)];
      in.candidate[size_t(t)].valid = ready[size_t(t)] && slot_ok;
    }
    in.choice_point = committed.tenant < 0 && (current.tenant < 0 || current.full_left <= pf_lead);

    // WAIT START AND END
    bool any_reserved = false;
    for (int t = 0; t < ten; ++t) any_reserved = any_reserved || (arb.offered(t) && arb.offered_reserved(t));
    uint64_t a0 = 0;
    for (const SimTile& tl : tiles) a0 += uint64_t(tl.left);
    for (const SimBatch* b : {&current, &committed}) {
      if (b->tenant >= 0 && b->admm) a0 += tile_cycles(sz, b->v, b->iter);
    }
    for (int t = 0; t < ten; ++t) {
      SimWait& w = wait[size_t(t)];
      const bool in_class = arb.offered(t) && arb.offered_reserved(t) == any_reserved;
      if (!in_class) {
        // A withheld offer after a strobe keeps the wait; anything else ends it unchecked.
        const bool strobe_before = (c - 1) % uint64_t(strobe_every) == 0;
        if (!(w.on && strobe_before && in.candidate[size_t(t)].valid)) w.on = false;
        continue;
      }
      if (!w.on) {
        w.on = true;
        w.c0 = c;
        w.start = WaitStart();
        w.start.credit = arb.settled_credit(t) - arb.auto_pending(t);
        w.start.tile_ops = a0;
        w.chosen.assign(size_t(ten), false);
      }
      if (in.sym_stb) ++w.start.strobes;
    }

    const ArbChoice ch = arb.cycle(in);

    if (ch.tenant >= 0) {
      const int t = ch.tenant;
      for (int u = 0; u < ten; ++u) {
        if (u != t && wait[size_t(u)].on) wait[size_t(u)].chosen[size_t(t)] = true;
      }
      SimWait& w = wait[size_t(t)];
      if (w.on) {
        WaitStart start = w.start;
        if (in.sym_stb) --start.strobes;
        start.chosen = w.chosen;
        const uint64_t bound = arb_wait_bound(sz, quanta, size_t(t), start);
        const uint64_t took = c - w.c0;
        ++checked;
        if (took > bound) {
          ok = false;
          std::printf("wait of tenant %d from %llu: %llu cycles, bound %llu (k0 %d, A0 %llu, N %d)\n", t,
                      (unsigned long long)w.c0, (unsigned long long)took, (unsigned long long)bound, start.credit,
                      (unsigned long long)start.tile_ops, start.strobes);
        } else {
          worst_margin = std::min(worst_margin, bound - took);
        }
        w.on = false;
      }
      const ArbCandidate& b = next[size_t(t)];
      committed = SimBatch();
      committed.tenant = t;
      committed.kind = b.kind;
      committed.v = b.nvec;
      committed.iter = b.iter;
      committed.full_left = b.nvec;
      committed.prefetched = c + uint64_t(pf_time);
      committed.admm = b.kind == KIND_ADMM || b.kind == KIND_AUTO;
      if (committed.admm) ++slots[size_t(t)];
      if (b.kind == KIND_AUTO) auto_slot_report[size_t(t)] = rng.below(2);
      ready[size_t(t)] = rng.below(2) == 0;
      draw(t);
    }
  }
}

void test_wait_simulation() {
  struct Mix {
    std::vector<int> rsv;
    std::vector<int> kinds;
    int strobe_every;
  };
  const std::vector<Mix> mixes = {
      {{5700, 5700}, {KIND_MMSE, KIND_MMSE}, 11400},
      {{5800, 3744}, {KIND_ADMM, KIND_MMSE}, 11400},
      {{3744, 1600, 1600, 800}, {KIND_MMSE, KIND_ADMM, KIND_AUTO, KIND_ZF}, 11400},
      {{20, 5700, 3000, 40}, {KIND_MMSE, KIND_ADMM, KIND_MMSE, KIND_AUTO}, 3000},
      {{64, 64, 64, 64}, {KIND_ADMM, KIND_ADMM, KIND_AUTO, KIND_MMSE}, 11400},
  };
  for (const Sizes& sz : {full_sizes(), layout_sizes()}) {
    for (size_t m = 0; m < mixes.size(); ++m) {
      uint64_t checked = 0, margin = ~0ull;
      bool ok = true;
      simulate_waits(sz, mixes[m].rsv, mixes[m].kinds, 0x5eed + m, 200000, mixes[m].strobe_every, checked, margin, ok);
      CHECK(ok && checked > 1000, "mix %zu at %d antennas: %llu waits, least margin %llu", m, sz.ant,
            (unsigned long long)checked, (unsigned long long)margin);
      std::printf("note: wait bound, mix %zu at %d antennas: %llu waits, least margin %llu cycles\n", m, sz.ant,
                  (unsigned long long)checked, (unsigned long long)margin);
    }
  }
}

// RING OCCUPANCY ON A SIMULATED ARRAY

// MMSE tenants with 48-vector batches on an array that gives every batch its charge in consecutive
// cycles, chooses the next batch PF_LEAD cycles before the current one ends and starts a batch
// chosen on an idle array after its prefetch. Vectors arrive through a bucket of 48 vectors filled at
// RATE / 256 per cycle, so no window holds more than r L + 48 of them, and leave with the batch's
// first 48 cycles. A flooding tenant stands for one whose own cost outruns its share: it is always
// ready, with batches charged up to C_MAX. Every other tenant's ring is checked against
// ring_peak_bound in every cycle.
namespace {

enum ArrivalPattern : int {
  ARRIVE_SMOOTH = 0,              // every whole vector as soon as the bucket holds it
  ARRIVE_BURST = 1,               // 48 vectors at once when the bucket is full
  ARRIVE_IDLE = 2,                // nothing, the bucket fills
  ARRIVE_PATTERNS = 3
};

struct RingMix {
  const char* name;
  std::vector<int> rsv;
  std::vector<int> rate;
  int strobe_every;               // 0 for no sym_stb, every batch slack
  bool random_patterns;           // otherwise every tenant arrives smoothly
  std::vector<bool> flood;        // always ready with ADMM batches of any K, ring not checked
};

struct RingResult {
  std::vector<int> peak;
  std::vector<double> bound;
  uint64_t round_ends = 0, shifted = 0, capped = 0;
  bool ok = true;
};

}  // namespace

// Rate at the share check edge for every tenant of rsv.
static std::vector<int> edge_rates(const Sizes& sz, const std::vector<int>& rsv, bool doubled = true) {
  int64_t sum_q = 0;
  for (int r : rsv) sum_q += turn_quantum(r);
  std::vector<int> rate;
  for (int r : rsv) {
    const int q = turn_quantum(r);
    const int factor = doubled ? share_factor(sz, q) : 1;
    rate.push_back(int(std::min<int64_t>(255, 256 * int64_t(q) / (sum_q * factor))));
  }
  return rate;
}

static RingResult simulate_rings(const Sizes& sz, const RingMix& mix, uint64_t seed, int cycles) {
  const int ten = int(mix.rsv.size());
  Rng rng(seed);
  TurnArbiter arb(sz, mix.rsv);
  std::vector<int> quanta;
  for (int r : mix.rsv) quanta.push_back(turn_quantum(r));

  RingResult res;
  res.peak.assign(size_t(ten), 0);
  for (int t = 0; t < ten; ++t) res.bound.push_back(ring_peak_bound(sz, mix.rate[size_t(t)], quanta, size_t(t)));

  const int pf_lead = prefetch_cycles(sz, KIND_ADMM) + 4;
  const int pf_time = prefetch_cycles(sz, KIND_MMSE) + 1;
  const int bucket_max = 48 * 256;
  std::vector<int> bucket(size_t(ten), bucket_max), pattern(size_t(ten), ARRIVE_SMOOTH), phase_left(size_t(ten), 0);
  std::vector<int64_t> arrived(size_t(ten), 0), chosen(size_t(ten), 0), popped(size_t(ten), 0);
  std::vector<bool> flood = mix.flood;
  flood.resize(size_t(ten), false);
  int cur_tenant = -1, cur_left = 0, cur_ops = 0, com_tenant = -1, com_charge = 0;
  uint64_t com_ready = 0;

  for (uint64_t c = 1; c < uint64_t(cycles); ++c) {
    // ARRIVALS
    for (int t = 0; t < ten; ++t) {
      int& b = bucket[size_t(t)];
      b = std::min(bucket_max, b + mix.rate[size_t(t)]);
      if (mix.random_patterns && --phase_left[size_t(t)] <= 0) {
        pattern[size_t(t)] = rng.below(ARRIVE_PATTERNS);
        phase_left[size_t(t)] = 1 + rng.below(rng.below(4) == 0 ? 20000 : 2000);
      }
      int take = 0;
      if (pattern[size_t(t)] == ARRIVE_SMOOTH) take = b / 256;
      if (pattern[size_t(t)] == ARRIVE_BURST && b == bucket_max) take = 48;
      b -= 256 * take;
      arrived[size_t(t)] += take;
    }

    // ARRAY OP
    if (cur_left == 0 && com_tenant >= 0 && c >= com_ready) {
      cur_tenant = com_tenant;
      cur_left = com_charge;
      cur_ops = 0;
      com_tenant = -1;
    }
    if (cur_left > 0) {
      if (!flood[size_t(cur_tenant)] && cur_ops < 48) ++popped[size_t(cur_tenant)];
      ++cur_ops;
      --cur_left;
    }

    // CHOICE
    ArbInputs in = inputs(ten);
    for (int t = 0; t < ten; ++t) {
      if (flood[size_t(t)]) {
        in.candidate[size_t(t)] = rng.below(2) ? batch(KIND_ADMM, 48, 1 + rng.below(8)) : batch(KIND_MMSE, 48);
      } else {
        in.candidate[size_t(t)] = batch(KIND_MMSE, 48);
        in.candidate[size_t(t)].valid = arrived[size_t(t)] - chosen[size_t(t)] >= 48;
      }
    }
    in.sym_stb = mix.strobe_every > 0 && c % uint64_t(mix.strobe_every) == 0;
    in.choice_point = com_tenant < 0 && cur_left <= pf_lead;
    std::vector<int> before(static_cast<size_t>(ten));
    std::vector<bool> offered(static_cast<size_t>(ten));
    for (int t = 0; t < ten; ++t) {
      before[size_t(t)] = arb.credit(t);
      offered[size_t(t)] = arb.offered(t);
    }
    const ArbChoice ch = arb.cycle(in);
    if (ch.round_end) {
      ++res.round_ends;
      if (ch.shift > 0) ++res.shifted;
      for (int t = 0; t < ten; ++t) {
        const int64_t q = quanta[size_t(t)];
        if (offered[size_t(t)] && before[size_t(t)] + (q << ch.shift) > q) ++res.capped;
      }
    }
    if (ch.tenant >= 0) {
      chosen[size_t(ch.tenant)] += 48;
      com_tenant = ch.tenant;
      com_charge = ch.charge;
      // A batch chosen on an idle array starts after its prefetch, otherwise back to back.
      com_ready = cur_left == 0 ? c + uint64_t(pf_time) : 0;
    }

    // RING CHECK
    for (int t = 0; t < ten; ++t) {
      if (flood[size_t(t)]) continue;
      const int ring = int(arrived[size_t(t)] - popped[size_t(t)]);
      res.peak[size_t(t)] = std::max(res.peak[size_t(t)], ring);
      if (ring > res.bound[size_t(t)]) res.ok = false;
    }
  }
  return res;
}

void test_ring_simulation() {
  for (const Sizes& sz : {full_sizes(), layout_sizes()}) {
    const std::vector<int> mid = {1632, 1312, 992, 736}, small = {544, 576, 64, 288};
    std::vector<RingMix> mixes = {
        {"50 + 40 + 30 + 20 MHz, three quanta below 48", mid, {50, 40, 30, 20}, 0, true, {}},
        {"50 + 40 + 30 + 20 MHz with strobes", mid, {50, 40, 30, 20}, 11400, true, {}},
        {"20 to 50 MHz at the share edge, bursts", mid, {}, 0, true, {}},
        {"quanta below BATCH_HOLD / 2", small, {}, 0, true, {}},
        {"two small quanta", {192, 288}, {}, 0, false, {}},
    };
    for (int t = 0; t < 4; ++t) {
      std::vector<bool> others(4, true);
      others[size_t(t)] = false;
      mixes.push_back({"20 to 50 MHz at the share edge, others flooding", mid, {}, 0, true, others});
      mixes.push_back({"20 to 50 MHz at the share edge, others flooding, smooth", mid, {}, 0, false, others});
      mixes.push_back({"quanta below BATCH_HOLD / 2, others flooding", small, {}, 0, true, others});
      mixes.push_back({"quanta below BATCH_HOLD / 2, others flooding, smooth", small, {}, 0, false, others});
    }
    Rng pick(0x7219 + uint64_t(sz.ant));
    for (int k = 0; k < 24; ++k) {
      RingMix m{"random quanta below 48", {}, {}, 0, true, {}};
      const int ten = 2 + pick.below(3);
      for (int t = 0; t < ten; ++t) {
        m.rsv.push_back(pick.below(3) == 0 ? pick.below(768) : 768 + pick.below(768));
        m.flood.push_back(t > 0 && pick.below(2) == 0);
      }
      if (k % 3 == 0) m.rsv[0] = 5700;
      mixes.push_back(m);
    }

    // The single share check lets a quantum below BATCH_HOLD / 2 fall behind its rate for good.
    {
      RingMix single{"single share check", small, edge_rates(sz, small, false), 0, false, {true, true, true, false}};
      const RingResult res = simulate_rings(sz, single, 0x51 + uint64_t(sz.ant), 1000000);
      CHECK(!res.ok && res.peak[3] > res.bound[3], "single share check at %d antennas: peak %d, bound %.0f", sz.ant,
            res.peak[3], res.bound[3]);
      std::printf("note: ring bound, single share check at %d antennas: tenant 3 at RATE %d peaks at %d, bound %.0f\n",
                  sz.ant, single.rate[3], res.peak[3], res.bound[3]);
    }

    for (size_t m = 0; m < mixes.size(); ++m) {
      RingMix& mix = mixes[m];
      if (mix.rate.empty()) mix.rate = edge_rates(sz, mix.rsv);
      const RingResult res = simulate_rings(sz, mix, 0x41a6 + 17 * m + uint64_t(sz.ant), 400000);
      double margin = 1e9;
      std::string peaks;
      for (size_t t = 0; t < mix.rsv.size(); ++t) {
        if (t < mix.flood.size() && mix.flood[t]) continue;
        margin = std::min(margin, res.bound[t] - res.peak[t]);
        peaks += " " + std::to_string(res.peak[t]) + "/" + std::to_string(int(std::ceil(res.bound[t])));
      }
      CHECK(res.ok, "ring above its bound, %s at %d antennas:%s", mix.name, sz.ant, peaks.c_str());
      std::printf("note: ring bound, %s at %d antennas: peak/bound%s, %llu round ends, %llu with s > 0, %llu capped "
                  "raises, least margin %.1f\n",
                  mix.name, sz.ant, peaks.c_str(), (unsigned long long)res.round_ends, (unsigned long long)res.shifted,
                  (unsigned long long)res.capped, margin);
    }
  }
}
