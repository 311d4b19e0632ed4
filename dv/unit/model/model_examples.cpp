#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "mtr_model.h"

using namespace mtr;

namespace {

Desc ul(int kind, int nprb, int iter) {
  Desc d;
  d.type = JOB_UL;
  d.kind = kind;
  d.nprb = nprb;
  d.iter = iter;
  return d;
}

TenantLoad tenant(int kind, int nprb, int iter, int rsv, int rate, int budget = 0) {
  TenantLoad t;
  t.job = ul(kind, nprb, iter);
  t.cfg.bundle = BUN_4;
  t.cfg.rsv = uint16_t(rsv);
  t.cfg.rate = rate;
  t.cfg.admm_budget = budget;
  return t;
}

std::string list(const std::vector<int>& v) {
  std::string s;
  for (size_t k = 0; k < v.size(); ++k) s += (k ? ", " : "") + std::to_string(v[k]);
  return s;
}

void costs(const Sizes& sz) {
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  std::printf("Job costs, %d antennas and %d layers, 4-PRB bundles (batches + drain term = cost)\n", sz.ant, sz.lay);
  struct Row {
    const char* name;
    Desc d;
    int budget;
  };
  const Row rows[] = {{"MMSE, 273 PRBs", ul(KIND_MMSE, 273, 1), 0},
                      {"ADMM, K = 3, 273 PRBs", ul(KIND_ADMM, 273, 3), 0},
                      {"AUTO, K = 3, ADMM budget 30, 273 PRBs", ul(KIND_AUTO, 273, 3), 30},
                      {"AUTO, K = 8, ADMM budget 3, 106 PRBs", ul(KIND_AUTO, 106, 8), 3},
                      {"ADMM, K = 8, 44 PRBs", ul(KIND_ADMM, 44, 8), 0},
                      {"MMSE, 1 PRB", ul(KIND_MMSE, 1, 1), 0}};
  for (const Row& r : rows) {
    cfg.admm_budget = r.budget;
    std::printf("  %-40s %6u + %4u = %6u\n", r.name, job_batch_cost(sz, r.d, cfg), drain_term(sz, r.d, cfg),
                job_cost(sz, r.d, cfg));
  }
}

void requirement(const Sizes& sz) {
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  const uint32_t mmse = job_cost(sz, ul(KIND_MMSE, 273, 1), cfg);
  const uint32_t admm = job_cost(sz, ul(KIND_ADMM, 273, 3), cfg);
  const int admm_rsv = int(admm);
  const int mmse_rsv = std::max(int(mmse), share_rsv_min(sz, 100, turn_quantum(admm_rsv)));
  std::printf("Requirement pairs, %d antennas and %d layers, SYM_CYCLES 11,400\n", sz.ant, sz.lay);
  std::printf("  two MMSE carriers: %u + %u = %u cycles, RSV 5,700 each: %s\n", mmse, mmse, 2 * mmse,
              2 * mmse <= 11400 && mmse <= 5700 ? "admitted" : "refused");
  std::printf("  ADMM K = 3 beside MMSE: %u + %u = %u cycles, RSV %d (Q %d) and %d (Q %d), %d in all: %s\n", admm,
              mmse, admm + mmse, admm_rsv, turn_quantum(admm_rsv), mmse_rsv, turn_quantum(mmse_rsv),
              admm_rsv + mmse_rsv, admm_rsv + mmse_rsv <= 11400 ? "admitted" : "does not fit");
  std::printf("  two ADMM carriers: %u cycles against 11,400: %s\n", 2 * admm,
              2 * admm > 11400 ? "the second is refused" : "both admitted");
}

void ring_rows(const Sizes& sz) {
  struct Example {
    const char* name;
    std::vector<TenantLoad> mix;
  };
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  const int admm_rsv = int(job_cost(sz, ul(KIND_ADMM, 273, 3), cfg));
  const int mmse_beside = share_rsv_min(sz, 100, turn_quantum(admm_rsv));

  // 40 MHz tenants at ADMM K = 8 keep RSV 1,600, AUTO tenants get the RSV of their job.
  const TenantLoad k8 = tenant(KIND_ADMM, 106, 8, 1600, 40);
  TenantLoad au = tenant(KIND_AUTO, 106, 8, 0, 40, 3);
  au.cfg.rsv = uint16_t(std::max<uint32_t>(1600, job_cost(sz, au.job, au.cfg)));

  const std::vector<Example> rows = {
      {"two 100 MHz MMSE", {tenant(KIND_MMSE, 273, 1, 5700, 100), tenant(KIND_MMSE, 273, 1, 5700, 100)}},
      {"ADMM K = 3 beside MMSE",
       {tenant(KIND_ADMM, 273, 3, admm_rsv, 100), tenant(KIND_MMSE, 273, 1, mmse_beside, 100)}},
      {"100 + 40 + 40 + 20 MHz MMSE",
       {tenant(KIND_MMSE, 273, 1, 3744, 100), tenant(KIND_MMSE, 106, 1, 1600, 40),
        tenant(KIND_MMSE, 106, 1, 1600, 40), tenant(KIND_MMSE, 51, 1, 800, 20)}},
      {"the same, ADMM K = 8 on the 40 MHz tenants",
       {tenant(KIND_MMSE, 273, 1, 3744, 100), k8, k8, tenant(KIND_MMSE, 51, 1, 800, 20)}},
      {"the same, AUTO K = 8, budget 3 on the 40 MHz tenants",
       {tenant(KIND_MMSE, 273, 1, 3744, 100), au, au, tenant(KIND_MMSE, 51, 1, 800, 20)}},
      {"50 + 40 + 30 + 20 MHz MMSE",
       {tenant(KIND_MMSE, 133, 1, 1500, 50), tenant(KIND_MMSE, 106, 1, 1200, 40), tenant(KIND_MMSE, 79, 1, 1000, 30),
        tenant(KIND_MMSE, 51, 1, 736, 20)}},
      {"four 50 MHz MMSE",
       {tenant(KIND_MMSE, 133, 1, 2850, 50), tenant(KIND_MMSE, 133, 1, 2850, 50),
        tenant(KIND_MMSE, 133, 1, 2850, 50), tenant(KIND_MMSE, 133, 1, 2850, 50)}},
      {"four 30 MHz MMSE",
       {tenant(KIND_MMSE, 79, 1, 2850, 30), tenant(KIND_MMSE, 79, 1, 2850, 30), tenant(KIND_MMSE, 79, 1, 2850, 30),
        tenant(KIND_MMSE, 79, 1, 2850, 30)}},
      {"50 + 30 + 30 + 20 MHz MMSE",
       {tenant(KIND_MMSE, 133, 1, 4384, 50), tenant(KIND_MMSE, 79, 1, 2630, 30), tenant(KIND_MMSE, 79, 1, 2630, 30),
        tenant(KIND_MMSE, 51, 1, 1753, 20)}},
  };

  std::printf("Ring examples, %d antennas and %d layers, 2,048-entry rings, SYM_CYCLES 11,400\n", sz.ant, sz.lay);
  for (Example e : rows) {
    // A tenant runs the largest job that its RSV admits.
    for (TenantLoad& t : e.mix) {
      if (job_cost(sz, t.job, t.cfg) > t.cfg.rsv) t.job.nprb = admitted_prbs(sz, t.job, t.cfg);
    }
    const RingRow r = ring_row(sz, e.mix);
    std::vector<int> rsv, cost, prbs, share, need;
    for (size_t t = 0; t < e.mix.size(); ++t) {
      rsv.push_back(e.mix[t].cfg.rsv);
      cost.push_back(int(r.cost[t]));
      prbs.push_back(e.mix[t].job.nprb);
      share.push_back(int(r.share[t]));
      need.push_back(256 * r.quanta[t]);
    }
    std::printf("  %s\n", e.name);
    std::printf("    PRBs %s, cost %s, RSV %s, Q %s%s\n", list(prbs).c_str(), list(cost).c_str(), list(rsv).c_str(),
                list(r.quanta).c_str(), r.admitted ? "" : " (not admitted)");
    std::printf("    share check RATE x SQ x F %s against 256 Q %s: %s\n", list(share).c_str(), list(need).c_str(),
                r.share_ok ? "passes" : "fails");
    std::printf("    ring check %s, %d in all\n", list(r.ring).c_str(), r.ring_sum);
    std::printf("    with own extra %s, %d in all: %s\n", list(r.peak).c_str(), r.peak_sum,
                r.peak_sum <= 2048 ? "fits" : "does not fit 2,048 entries");
  }
}

void drain_bounds(const Sizes& sz) {
  TenantCfg cfg;
  cfg.bundle = BUN_4;
  const int admm_rsv = int(job_cost(sz, ul(KIND_ADMM, 273, 3), cfg));
  const std::vector<int> pair = {turn_quantum(admm_rsv), turn_quantum(share_rsv_min(sz, 100, turn_quantum(admm_rsv)))};
  const TenantLoad au = tenant(KIND_AUTO, 106, 8, 0, 40, 3);
  const int auto_rsv = int(std::max<uint32_t>(1600, job_cost(sz, au.job, au.cfg)));
  const std::vector<int> mix = {turn_quantum(3744), turn_quantum(auto_rsv), turn_quantum(auto_rsv), turn_quantum(800)};
  std::printf("Drain bounds, %d antennas and %d layers (offer to last final, last tile op to last final, job end)\n",
              sz.ant, sz.lay);
  std::printf("  ADMM K = 3 beside MMSE, quanta %s, 48 vectors: %llu, %llu; last two batches 48 and 12: %llu\n",
              list(pair).c_str(), (unsigned long long)drain_turn_bound(sz, pair, 0, 48),
              (unsigned long long)drain_wait_bound(sz, pair, 0, 48),
              (unsigned long long)job_end_drain_bound(sz, pair, 0, 48, 12));
  std::printf("  40 MHz AUTO tenant among quanta %s, 48 vectors: %llu, %llu\n", list(mix).c_str(),
              (unsigned long long)drain_turn_bound(sz, mix, 1, 48), (unsigned long long)drain_wait_bound(sz, mix, 1, 48));
}

}  // namespace

int main() {
  for (const Sizes& sz : {full_sizes(), layout_sizes()}) {
    costs(sz);
    requirement(sz);
    ring_rows(sz);
    drain_bounds(sz);
    std::printf("\n");
  }
  return 0;
}
