#include <algorithm>
#include <cmath>

#include "mtr_model.h"

namespace mtr {

// COST WITHOUT THE DRAIN TERM

uint32_t job_batch_cost(const Sizes& sz, const Desc& d, const TenantCfg& cfg) {
  return job_cost(sz, d, cfg) - drain_term(sz, d, cfg);
}

// ADMISSION PER INTERVAL

IntervalAdmission admit_interval(const Sizes& sz, const TenantCfg& cfg, const std::vector<Desc>& jobs) {
  IntervalAdmission a;
  for (const Desc& d : jobs) {
    const uint32_t cost = job_cost(sz, d, cfg);
    const bool fits = uint64_t(a.charge) + cost <= cfg.rsv;
    a.cost.push_back(cost);
    a.admitted.push_back(fits);
    if (fits) a.charge += cost;
  }
  return a;
}

int admitted_prbs(const Sizes& sz, const Desc& d, const TenantCfg& cfg) {
  int best = 0;
  for (int n = 1; d.prb0 + n <= cfg.nprb; ++n) {
    Desc j = d;
    j.nprb = n;
    if (job_cost(sz, j, cfg) <= cfg.rsv) best = n;
  }
  return best;
}

uint32_t drain_rsv_min(const Sizes& sz, const Desc& d, const TenantCfg& cfg) { return job_cost(sz, d, cfg); }

// DRAIN WAIT

uint64_t drain_hold_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, const WaitStart& start,
                          int vectors) {
  return arb_wait_bound(sz, quanta, t, start) + uint64_t(vectors);
}

uint64_t drain_turn_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, int vectors) {
  WaitStart w;
  w.credit = -(cost_max(sz) - 1);
  w.tile_ops = uint64_t(2 * int64_t(std::count_if(quanta.begin(), quanta.end(), [](int q) { return q > 0; })) *
                        tile_max(sz));
  w.strobes = 1;
  return drain_hold_bound(sz, quanta, t, w, vectors) + kHoldToResult;
}

uint64_t drain_wait_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, int vectors) {
  return kTileRt + 2 + kDrainOffer + drain_turn_bound(sz, quanta, t, vectors);
}

uint64_t job_end_drain_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, int older, int last) {
  return kTileRt + 2 + kDrainOffer + drain_turn_bound(sz, quanta, t, older) + kDrainOffer +
         drain_turn_bound(sz, quanta, t, last);
}

// RING LOAD

uint32_t symbol_tile_ops(const Sizes& sz, const Desc& d, const TenantCfg& cfg) {
  if (d.type != JOB_UL) return 0;
  if (d.kind == KIND_ADMM) {
    uint32_t term = 0;
    for (int v : job_batches(d, cfg)) term += tile_term(sz, v, d.iter);
    return term;
  }
  if (d.kind == KIND_AUTO) return uint32_t(std::min(job_groups(d, cfg), cfg.admm_budget)) * group_tile_term(sz, cfg, d.iter);
  return 0;
}

static std::vector<int> mix_quanta(const std::vector<TenantLoad>& mix) {
  std::vector<int> q;
  for (const TenantLoad& m : mix) q.push_back(turn_quantum(m.cfg.rsv));
  return q;
}

OwnLoad drain_ring_load(const Sizes& sz, const std::vector<TenantLoad>& mix, size_t t) {
  const TenantLoad& me = mix[t];
  OwnLoad own = own_load(sz, me.job, me.cfg);
  const int kind = me.job.type == JOB_DL ? KIND_ZF : me.job.kind;
  const std::vector<int> batches = job_batches(me.job, me.cfg);
  if (kind == KIND_ADMM && !batches.empty()) {
    // Drain turns are charged to the credit and carry no vectors, so the term is spread over the
    // job's batches on top of the full batch's charge.
    const double v_t = own.cycles_per_vector > 0 ? double(own.largest_charge) / own.cycles_per_vector : 48.0;
    const double spread = double(drain_term(sz, me.job, me.cfg)) / double(batches.size());
    own.cycles_per_vector = (double(own.largest_charge) + spread) / v_t;
  }
  if (own.own_wait > 0) {
    for (size_t u = 0; u < mix.size(); ++u) {
      if (u != t) own.other_tile_ops += int(symbol_tile_ops(sz, mix[u].job, mix[u].cfg));
    }
  }
  return own;
}

double drain_ring_peak(const Sizes& sz, const std::vector<TenantLoad>& mix, size_t t) {
  return ring_peak_bound(sz, mix[t].cfg.rate, mix_quanta(mix), t, drain_ring_load(sz, mix, t));
}

RingRow ring_row(const Sizes& sz, const std::vector<TenantLoad>& mix, int sym_cycles) {
  RingRow row;
  row.quanta = mix_quanta(mix);
  int sum_q = 0;
  int64_t sum_rsv = 0;
  for (size_t t = 0; t < mix.size(); ++t) {
    sum_q += row.quanta[t];
    sum_rsv += mix[t].cfg.rsv;
  }
  row.admitted = sum_rsv <= sym_cycles;
  for (size_t t = 0; t < mix.size(); ++t) {
    const TenantLoad& m = mix[t];
    const uint32_t cost = job_cost(sz, m.job, m.cfg);
    row.cost.push_back(cost);
    row.admitted = row.admitted && cost <= m.cfg.rsv;
    const int64_t share = int64_t(m.cfg.rate) * sum_q * share_factor(sz, row.quanta[t]);
    row.share.push_back(share);
    row.share_ok = row.share_ok && share <= 256 * int64_t(row.quanta[t]);
    const int ring = ring_need(sz, m.cfg.rate, row.quanta[t], sum_q, int(mix.size()));
    const int peak = std::max(ring, int(std::ceil(drain_ring_peak(sz, mix, t) - 1e-9)));
    row.ring.push_back(ring);
    row.peak.push_back(peak);
    row.ring_sum += ring;
    row.peak_sum += peak;
  }
  return row;
}

}  // namespace mtr
