#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "check.h"
#include "mtr_model.h"

using namespace mtr;

// ADMISSION TERM AND COST

static Desc ul_job_desc(int kind, int nprb, int iter, int prb0 = 0) {
  Desc d;
  d.type = JOB_UL;
  d.kind = kind;
  d.prb0 = prb0;
  d.nprb = nprb;
  d.iter = iter;
  return d;
}

void test_drain_term() {
  const Sizes sz = full_sizes(), l = layout_sizes();
  TenantCfg cfg;
  cfg.bundle = BUN_4;

  // ADMM: the two largest batches of the job, which an abort can leave to drain.
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 273, 3), cfg) == 48 + 48, "ADMM 273 PRBs");
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 1, 3), cfg) == 12, "ADMM one batch");
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 8, 8), cfg) == 96, "ADMM 8 PRBs");
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 7, 2, 1), cfg) == 36 + 48, "ADMM from PRB 1: 36 then 48");
  CHECK(drain_term(l, ul_job_desc(KIND_ADMM, 273, 3), cfg) == 96, "ADMM at 8 x 4");
  TenantCfg b2 = cfg;
  b2.bundle = BUN_2;
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 273, 3), b2) == 24 + 24, "ADMM 2-PRB bundles");
  TenantCfg b16 = cfg;
  b16.bundle = BUN_16;
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 30, 3), b16) == 48 + 48, "ADMM 16-PRB bundles, 14-PRB tail");

  // A batch followed by a smaller one before the last batch drains on its own turn: 48 and 24 from
  // PRB 2 with 8-PRB bundles, 48 and 12 from PRB 3 with 16-PRB bundles, each besides the two largest.
  TenantCfg b8 = cfg;
  b8.bundle = BUN_8;
  CHECK(job_batches(ul_job_desc(KIND_ADMM, 40, 3, 2), b8).size() == 11, "8-PRB bundles from PRB 2");
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 40, 3, 2), b8) == 48 + 48 + 48, "ADMM 8-PRB bundles from PRB 2 %u",
        drain_term(sz, ul_job_desc(KIND_ADMM, 40, 3, 2), b8));
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 30, 3, 3), b16) == 48 + 48 + 48, "ADMM 16-PRB bundles from PRB 3 %u",
        drain_term(sz, ul_job_desc(KIND_ADMM, 30, 3, 3), b16));
  CHECK(drain_term(sz, ul_job_desc(KIND_ADMM, 6, 3, 2), b8) == 48 + 24, "a pair at the end is counted once");

  // AUTO: 12 B vectors for each group up to the budget, at most the job's vectors.
  TenantCfg a = cfg;
  a.admm_budget = 3;
  CHECK(drain_term(sz, ul_job_desc(KIND_AUTO, 106, 8), a) == 3 * 48, "AUTO budget 3");
  a.admm_budget = 30;
  CHECK(drain_term(sz, ul_job_desc(KIND_AUTO, 8, 8), a) == 2 * 48, "AUTO budget above the groups");
  a.admm_budget = 0;
  CHECK(drain_term(sz, ul_job_desc(KIND_AUTO, 106, 8), a) == 0, "AUTO budget 0");
  a.admm_budget = 2;
  a.bundle = BUN_16;
  CHECK(drain_term(sz, ul_job_desc(KIND_AUTO, 106, 8), a) == 2 * 192, "AUTO 16-PRB bundles");
  CHECK(drain_term(sz, ul_job_desc(KIND_AUTO, 5, 8), a) == 60, "AUTO capped at the job's vectors");
  CHECK(drain_term(l, ul_job_desc(KIND_AUTO, 1, 8), a) == 12, "AUTO one PRB at 8 x 4");

  // MMSE, DL and EST jobs have none.
  CHECK(drain_term(sz, ul_job_desc(KIND_MMSE, 273, 1), cfg) == 0, "MMSE");
  Desc dl = ul_job_desc(KIND_ZF, 273, 1);
  dl.type = JOB_DL;
  CHECK(drain_term(sz, dl, cfg) == 0 && job_cost(sz, dl, cfg) == 3303, "DL");
  Desc est = ul_job_desc(KIND_ADMM, 273, 3);
  est.type = JOB_EST;
  CHECK(drain_term(sz, est, cfg) == 0 && job_cost(sz, est, cfg) == 0, "EST");

  // The cost is the batch part plus the term at both sizes.
  for (const Sizes& s : {sz, l}) {
    for (int kind : {KIND_MMSE, KIND_ADMM, KIND_AUTO}) {
      for (int n : {1, 4, 7, 44, 106, 273}) {
        const Desc d = ul_job_desc(kind, n, 3);
        CHECK(job_cost(s, d, a) == job_batch_cost(s, d, a) + drain_term(s, d, a), "cost of kind %d, %d PRBs", kind,
              n);
      }
    }
  }
}

// REQUIREMENT FIGURES

void test_drain_requirement() {
  const Sizes sz = full_sizes();
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  const Desc mmse = ul_job_desc(KIND_MMSE, 273, 1);
  const Desc admm = ul_job_desc(KIND_ADMM, 273, 3);

  // Two 100 MHz MMSE carriers at RSV 5,700.
  TenantCfg m = cfg;
  m.rsv = 5700;
  CHECK(job_cost(sz, mmse, m) == 3303 && admit_interval(sz, m, {mmse}).admitted[0], "MMSE carrier");

  // ADMM K = 3 at RSV 5,883 beside MMSE at RSV 3,776: both admitted, 9,186 cycles of 11,400, and the host
  // page accepts the pair (share check 100 x 301 <= 256 x 118).
  TenantCfg a = cfg;
  a.rsv = 5883;
  CHECK(job_cost(sz, admm, a) == 5883 && drain_rsv_min(sz, admm, a) == 5883, "ADMM carrier %u",
        job_cost(sz, admm, a));
  CHECK(admit_interval(sz, a, {admm}).admitted[0], "ADMM admitted at 5,883");
  a.rsv = 5882;
  CHECK(!admit_interval(sz, a, {admm}).admitted[0], "ADMM refused at 5,882");
  m.rsv = 3776;
  CHECK(admit_interval(sz, m, {mmse}).admitted[0] && job_cost(sz, admm, a) + job_cost(sz, mmse, m) == 9186 &&
            5883 + 3776 <= 11400,
        "pair within a symbol");
  CHECK(share_rsv_min(sz, 100, turn_quantum(5883)) == 3776, "MMSE reservation beside 5,883: %d",
        share_rsv_min(sz, 100, turn_quantum(5883)));

  // The host page accepts the pair with the rings of its check, and refuses two ADMM carriers at 5,883.
  std::vector<HostTenant> page(2);
  for (int t = 0; t < 2; ++t) {
    HostTenant& h = page[size_t(t)];
    h.enabled = true;
    h.rate = 100;
    h.aing_base = h.ling_base = 1024 * t;
    h.aing_size = h.ling_size = 1024;
    h.egr_base = 2048 * t;
    h.egr_size = 2048;
    h.cmem_base = 4096 * t;
    h.cmem_limit = 4096 * (t + 1);
  }
  page[0].rsv = 5883;
  page[1].rsv = 3776;
  HostVerdict v = host_check(sz, page, 11400);
  CHECK(v.ok, "pair accepted: %s", v.why.c_str());
  CHECK(ring_need(sz, 100, 183, 301, 2) == 453 && ring_need(sz, 100, 118, 301, 2) == 504, "pair rings");
  page[1].rsv = 3744;
  v = host_check(sz, page, 11400);
  CHECK(!v.ok && v.why.find("share") != std::string::npos, "MMSE at 3,744 refused: %s", v.why.c_str());
  page[1].rsv = 5883;
  v = host_check(sz, page, 11400);
  CHECK(!v.ok && v.why.find("RSV sum") != std::string::npos, "two ADMM reservations refused: %s", v.why.c_str());

  // validate_push takes the same cost.
  AdmitState st;
  st.slot = 0;
  st.sym = 0;
  Desc push = admm;
  push.slot = 0;
  push.sym = 1;
  TenantCfg pc = cfg;
  pc.kinds = 1u << KIND_ADMM;
  pc.rsv = 5882;
  CHECK(validate_push(sz, push, pc, HostCfg(), st) == VE_ADMIT, "push refused one short");
  pc.rsv = 5883;
  CHECK(validate_push(sz, push, pc, HostCfg(), st) == VE_NONE && st.charge[st.index + 1] == 5883, "push admitted");

  // Two ADMM carriers: every split of 11,400 leaves one below 5,883.
  bool any = false;
  for (int r0 = 0; r0 <= 11400; r0 += 4) {
    TenantCfg c0 = cfg, c1 = cfg;
    c0.rsv = uint16_t(r0);
    c1.rsv = uint16_t(11400 - r0);
    any = any || (admit_interval(sz, c0, {admm}).admitted[0] && admit_interval(sz, c1, {admm}).admitted[0]);
  }
  CHECK(!any && 2 * job_cost(sz, admm, cfg) == 11766, "two ADMM carriers refused");

  // Jobs of one interval in push order: a second job that would pass R_T is refused, a smaller one later
  // still fits.
  TenantCfg t = cfg;
  t.rsv = 1600;
  const Desc k8 = ul_job_desc(KIND_ADMM, 20, 8);
  const IntervalAdmission ia = admit_interval(sz, t, {k8, k8, ul_job_desc(KIND_MMSE, 2, 1)});
  CHECK(ia.cost[0] == 5 * 144 + 96 && ia.admitted[0] && !ia.admitted[1] && ia.admitted[2] &&
            ia.charge == 816 + 39,
        "interval pushes %u %u", ia.cost[0], ia.charge);
  // The largest ADMM K = 8 job at RSV 1,600: ten batches of 48 with their tile terms (1,440) and the
  // drain of the two largest (96). A 1-PRB batch more holds 39 + 8 x 12 cycles, so 41 PRBs cost 1,671.
  CHECK(admitted_prbs(sz, k8, t) == 40, "ADMM K = 8 at 1,600: %d PRBs", admitted_prbs(sz, k8, t));
}

// DRAIN WAIT BOUNDS

void test_drain_bounds() {
  const Sizes sz = full_sizes(), l = layout_sizes();
  const std::vector<int> pair = {183, 118};
  // Any credit: k0 = -143 gives D = 1 and E = 1 at Q 183, so W = 96 + 4 x 96 + 2 x 118 + 143 + 1 = 860.
  CHECK(arb_wait_worst(sz, pair, 0) == 860, "W %llu", (unsigned long long)arb_wait_worst(sz, pair, 0));
  CHECK(drain_turn_bound(sz, pair, 0, 48) == 860 + 48 + 19, "turn %llu",
        (unsigned long long)drain_turn_bound(sz, pair, 0, 48));
  CHECK(drain_wait_bound(sz, pair, 0, 48) == 12 + 2 + 2 + 927, "wait %llu",
        (unsigned long long)drain_wait_bound(sz, pair, 0, 48));
  CHECK(job_end_drain_bound(sz, pair, 0, 48, 12) == 14 + 2 + 927 + 2 + 891, "job end %llu",
        (unsigned long long)job_end_drain_bound(sz, pair, 0, 48, 12));

  // With the figures of c0: a positive credit, no tile ops and no strobe leave 2 BATCH_HOLD and one
  // round of the other tenant.
  WaitStart w;
  w.credit = 5;
  CHECK(drain_hold_bound(sz, pair, 0, w, 30) == 96 + 118 + 143 + 30, "hold bound %llu",
        (unsigned long long)drain_hold_bound(sz, pair, 0, w, 30));

  // The bound grows with the hold, one cycle per vector, at both sizes.
  for (const Sizes& s : {sz, l}) {
    for (int v = 1; v < 48; ++v)
      CHECK(drain_turn_bound(s, pair, 0, v + 1) == drain_turn_bound(s, pair, 0, v) + 1, "hold %d", v);
  }
}

// RING LOAD

void test_drain_ring() {
  const Sizes sz = full_sizes();
  TenantCfg c;
  c.bundle = BUN_4;
  auto tenant = [&](int kind, int nprb, int iter, int rsv, int rate, int budget) {
    TenantLoad t;
    t.job = ul_job_desc(kind, nprb, iter);
    t.cfg = c;
    t.cfg.rsv = uint16_t(rsv);
    t.cfg.rate = rate;
    t.cfg.admm_budget = budget;
    return t;
  };

  // 100 + 40 + 40 + 20 MHz with AUTO K = 8, budget 3 at RSV 1,719 (Q 53): 1,719 / 1,272 cycles per
  // vector with the drain term. 2 x 53 < 144, so the turns count at half a quantum and do not carry
  // it (40 x 1.351 x 248 x 2 > 256 x 53): 1,272 (1 - 13,568 / 26,814) = 628.4 more. Each AUTO tenant
  // also waits through its three groups (468) and the other's 288 tile ops, 40 x 756 / 256 = 118.1.
  std::vector<TenantLoad> mix = {tenant(KIND_MMSE, 273, 1, 3744, 100, 0), tenant(KIND_AUTO, 106, 8, 1719, 40, 3),
                                 tenant(KIND_AUTO, 106, 8, 1719, 40, 3), tenant(KIND_MMSE, 51, 1, 800, 20, 0)};
  const OwnLoad load = drain_ring_load(sz, mix, 1);
  CHECK(load.other_tile_ops == 288 && load.own_wait == 468, "AUTO ring load %d %d", load.other_tile_ops, load.own_wait);
  const RingRow row = ring_row(sz, mix);
  CHECK(row.admitted && row.share_ok && row.quanta == std::vector<int>({117, 53, 53, 25}), "AUTO row admitted");
  const double auto_bound = 192 + 40.0 * 1491 / 256 + 1272 * (1 - 13568 / (40 * 1719.0 / 1272 * 248 * 2)) + 40.0 * 756 / 256;
  CHECK(std::fabs(drain_ring_peak(sz, mix, 1) - auto_bound) < 1e-6, "AUTO bound %.3f", drain_ring_peak(sz, mix, 1));
  CHECK(row.ring == std::vector<int>({725, 425, 425, 313}) && row.peak[1] == 1172 && row.peak[2] == 1172 &&
            row.peak_sum == 3382,
        "AUTO row rings %d %d %d %d, peak %d, sum %d", row.ring[0], row.ring[1], row.ring[2], row.ring[3], row.peak[1],
        row.peak_sum);
  CHECK(row.peak_sum > 2048, "the AUTO row does not fit 2,048 entries");

  // ADMM K = 3 at RSV 5,883 beside MMSE at 3,776: 84 + 96 / 69 cycles per 48 vectors with the drain term,
  // not carried (100 x 1.779 x 301 > 256 x 183), so 3,276 (1 - 46,848 / 53,548) = 409.9 more, and 28.1
  // for its own slots, 891 in all.
  const std::vector<TenantLoad> pair = {tenant(KIND_ADMM, 273, 3, 5883, 100, 0), tenant(KIND_MMSE, 273, 1, 3776, 100, 0)};
  const RingRow pr = ring_row(sz, pair);
  CHECK(pr.admitted && pr.share_ok && pr.ring == std::vector<int>({453, 504}) && pr.peak[0] == 891 &&
            pr.peak_sum == 1395,
        "ADMM pair peak %d, sum %d", pr.peak[0], pr.peak_sum);
  const double per_vector = (84 + 96.0 / 69) / 48;
  CHECK(std::fabs(drain_ring_peak(sz, pair, 0) - (192 + 100.0 * 667 / 256 + 3276 * (1 - 46848 / (100 * per_vector * 301)) +
                                                  100.0 / 256 * 72)) < 1e-6,
        "ADMM pair bound %.3f", drain_ring_peak(sz, pair, 0));

  // ADMM K = 8 on the 40 MHz tenants at RSV 1,600: 40 PRBs admitted (1,536 cycles, 480 vectors in 10
  // batches). 2 x 50 < 144, so 480 (1 - 12,800 / (40 x (144 + 96 / 10) / 48 x 242 x 2)) + 30 more than
  // 424.0, 835 each.
  std::vector<TenantLoad> k8 = mix;
  for (size_t t : {size_t(1), size_t(2)}) {
    k8[t] = tenant(KIND_ADMM, 40, 8, 1600, 40, 0);
  }
  const RingRow kr = ring_row(sz, k8);
  CHECK(kr.admitted && kr.cost[1] == 1536 && kr.ring == std::vector<int>({720, 425, 425, 312}) && kr.peak[1] == 835 &&
            kr.peak_sum == 2702,
        "ADMM K = 8 row: cost %u, peak %d, sum %d", kr.cost[1], kr.peak[1], kr.peak_sum);

  // An MMSE tenant has no own extra and ignores the others' tile ops.
  CHECK(drain_ring_load(sz, mix, 0).other_tile_ops == 0 && row.peak[0] == row.ring[0], "MMSE no extra");
}
