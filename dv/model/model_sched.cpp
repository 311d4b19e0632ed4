#include <algorithm>
#include <cmath>

#include "mtr_model.h"

namespace mtr {

static const int kBatchPrb = 4;
static const int kQueueDepth = 16;
static const int kCplDepth = 16;

// COMPLETION

uint32_t completion_entry(int tag, int status, int type, int info) {
  return (1u << 31) | ((uint32_t(info) & 0xFFu) << 16) | ((uint32_t(type) & 3u) << 12) |
         ((uint32_t(status) & 0xFu) << 8) | (uint32_t(tag) & 0xFFu);
}

// GROUPS AND BATCHES

int side_words(const Sizes& sz) { return (3 * sz.lay + 7) / 8; }

int prefetch_cycles(const Sizes& sz, int kind) {
  int pm = sz.rec_words() + 1;
  return kind == KIND_ADMM ? pm + side_words(sz) : pm;
}

int job_groups(const Desc& d, const TenantCfg& cfg) {
  const int b = cfg.prbs_per_group();
  const int p1 = d.prb0 + d.nprb - 1;
  return p1 / b - d.prb0 / b + 1;
}

std::vector<Batch> job_batch_list(const Desc& d, const TenantCfg& cfg) {
  const int b = cfg.prbs_per_group();
  std::vector<Batch> list;
  int prb = d.prb0;
  const int end = d.prb0 + d.nprb;
  while (prb < end) {
    const int group = prb / b;
    const int portion_end = std::min(end, (group + 1) * b);
    while (prb < portion_end) {
      const int n = std::min(kBatchPrb, portion_end - prb);
      list.push_back(Batch{group, 12 * (prb - d.prb0), 12 * n});
      prb += n;
    }
  }
  return list;
}

std::vector<int> job_batches(const Desc& d, const TenantCfg& cfg) {
  std::vector<int> v;
  for (const Batch& b : job_batch_list(d, cfg)) v.push_back(b.nvec);
  return v;
}

int record_addr(const Sizes& sz, int bank_base, const Desc& bank_job, const TenantCfg& cfg, int g) {
  const int g0 = bank_job.prb0 / cfg.prbs_per_group();
  return bank_base + sz.rec_words() * (g - g0);
}

// COST

int span_cycles(const Sizes& sz) { return std::max(sz.rec_words() + side_words(sz) + 8, sz.lay / 2 + 12); }

uint32_t tile_cycles(const Sizes& sz, int v, int iter) { return static_cast<uint32_t>(iter * v / sz.tiles()); }

uint32_t tile_term(const Sizes& sz, int v, int iter) {
  return static_cast<uint32_t>(iter * std::max(v / sz.tiles(), kTileRt));
}

uint32_t group_tile_term(const Sizes& sz, const TenantCfg& cfg, int iter) {
  uint32_t term = 0;
  const int b = cfg.prbs_per_group();
  for (int prb = 0; prb < b; prb += kBatchPrb) term += tile_term(sz, 12 * std::min(kBatchPrb, b - prb), iter);
  return term;
}

uint32_t batch_cost(const Sizes& sz, int kind, int v, int iter) {
  const uint32_t spaced = static_cast<uint32_t>(std::max(v, span_cycles(sz)));
  return kind == KIND_ADMM ? spaced + tile_term(sz, v, iter) : spaced;
}

uint32_t job_cost(const Sizes& sz, const Desc& d, const TenantCfg& cfg) {
  if (d.type == JOB_EST) return 0;
  const int kind = d.type == JOB_DL ? KIND_ZF : d.kind;
  uint32_t cost = 0;
  for (int v : job_batches(d, cfg)) {
    cost += static_cast<uint32_t>(std::max(v, span_cycles(sz)));
    if (kind == KIND_ADMM) cost += tile_term(sz, v, d.iter);
  }
  if (kind == KIND_AUTO) {
    const int share = std::min(job_groups(d, cfg), cfg.admm_budget);
    cost += uint32_t(share) * group_tile_term(sz, cfg, d.iter);
  }
  return cost + drain_term(sz, d, cfg);
}

// AUTO BUDGETS

int AutoBudgets::data_budget(int own) const {
  int b = own;
  for (int k = 0; k < 2; ++k) b = std::max(b, bank_[k]);
  for (const auto& e : queued_) b = std::max(b, est_budget(e.first));
  return b;
}

int AutoBudgets::est_budget(int key) const {
  auto it = queued_.find(key);
  if (it == queued_.end()) return est_of(key);
  int b = it->second;
  for (auto d = unbound_.upper_bound(key); d != unbound_.end(); ++d) b = std::min(b, d->second);
  return b;
}

int AutoBudgets::admit_data(int key, int own) {
  const int b = data_budget(own);
  unbound_[key] = b;
  data_all_[key] = b;
  return b;
}

int AutoBudgets::admit_est(int key, int own) {
  queued_[key] = own;
  return est_budget(key);
}

void AutoBudgets::bound(int key) { unbound_.erase(key); }

int AutoBudgets::est_claimed(int key, int bank) {
  const bool automatic = queued_.count(key) != 0;
  const int b = automatic ? est_budget(key) : -1;
  if (automatic) {
    claimed_[key] = b;
    queued_.erase(key);
  }
  if (bank >= 0 && bank < 2) bank_[bank] = b;
  return b;
}

void AutoBudgets::est_ended(int key) { queued_.erase(key); }

void AutoBudgets::bank_released(int bank) {
  if (bank >= 0 && bank < 2) bank_[bank] = -1;
}

void AutoBudgets::reset() {
  unbound_.clear();
  queued_.clear();
  bank_[0] = bank_[1] = -1;
}

int AutoBudgets::data_of(int key) const {
  auto it = data_all_.find(key);
  return it == data_all_.end() ? -1 : it->second;
}

int AutoBudgets::est_of(int key) const {
  auto it = claimed_.find(key);
  return it == claimed_.end() ? -1 : it->second;
}

int bank_words(const Sizes& sz, const Desc& d, const TenantCfg& cfg) {
  const int g = job_groups(d, cfg);
  int words = g * sz.rec_words();
  if (d.kind == KIND_ADMM) words += g * side_words(sz);
  if (d.kind == KIND_AUTO) words += std::min(g, cfg.admm_budget) * side_words(sz);
  return words;
}

int turn_cycles(const Sizes& sz) { return std::max(48, prefetch_cycles(sz, KIND_ADMM) + 8); }

uint32_t reserved_wait_bound(const Sizes& sz, bool admm_load) {
  const int other_quanta = HostCfg().sym_cycles >> kQShift;
  const int tile = admm_load ? 2 * sz.ten * tile_max(sz) : 0;
  return static_cast<uint32_t>(2 * batch_hold(sz) + tile + 2 * other_quanta + (sz.ten - 1) * (cost_max(sz) - 1) + 1);
}

uint32_t first_op_bound(const Sizes& sz, bool admm_load) {
  return 1 + reserved_wait_bound(sz, admm_load) + static_cast<uint32_t>(batch_hold(sz));
}

// RESERVED SHARE

uint32_t uncharged_bound(const Sizes& sz, bool admm_load) {
  // Two ADMM slots per tenant carried in, and one late AUTO charge per tenant.
  const int head = 2 * batch_hold(sz);
  return static_cast<uint32_t>(admm_load ? head + 3 * tile_max(sz) * sz.ten : head);
}

uint32_t reserved_share_floor(const Sizes& sz, uint32_t rsv, uint32_t largest_cost, bool admm_load) {
  const uint32_t short_by = std::max(largest_cost > 0 ? largest_cost - 1 : 0u, uncharged_bound(sz, admm_load));
  return rsv > short_by ? rsv - short_by : 0;
}

// INGRESS BACKLOG AND TURNS

int quantum(const Sizes& sz, const std::vector<int>& rates, size_t t) {
  int sum = 0;
  for (int r : rates) sum += r;
  if (sum > 200) return 1;
  const int64_t need = int64_t(rates[t]) * int64_t(rates.size()) * turn_cycles(sz);
  return int(std::max<int64_t>(1, (need + 48 * 256 - 1) / (48 * 256)));
}

uint32_t turn_wait_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, uint32_t tile) {
  int others = 0;
  for (size_t u = 0; u < quanta.size(); ++u) {
    if (u != t) others += quanta[u];
  }
  return uint32_t((2 + others) * turn_cycles(sz)) + tile;
}

uint32_t tile_wait_allowance(const Sizes& sz, const std::vector<int>& quanta, size_t t) {
  int others = 0;
  for (size_t u = 0; u < quanta.size(); ++u) {
    if (u != t) others += quanta[u];
  }
  return tile_cycles(sz, 48, 8) * uint32_t(2 * int(quanta.size()) + others);
}

int tile_backlog_window(const Sizes& sz, const std::vector<int>& quanta) {
  int total = 0;
  for (int q : quanta) total += q;
  return (2 + total) * turn_cycles(sz) + int(tile_cycles(sz, 48, 8)) * (2 * int(quanta.size()) + total);
}

int ring_entries(int rate, int window) { return 96 + (rate * window + 255) / 256; }

double ring_bound(const Sizes& sz, int rate, uint32_t wait, double growth) {
  return 96.0 + rate / 256.0 * (double(wait) + turn_cycles(sz)) + 48.0 + growth;
}

// TURN CREDIT CONSTANTS

int batch_hold(const Sizes& sz) { return std::max(48, span_cycles(sz)); }

int tile_max(const Sizes& sz) { return 8 * 48 / sz.tiles(); }

int cost_max(const Sizes& sz) { return batch_hold(sz) + tile_max(sz); }

int ring_fix(const Sizes&) { return 4 * 48; }

int ring_hold(const Sizes& sz) { return 2 * batch_hold(sz); }

int turn_quantum(int rsv) { return std::max(1, rsv >> kQShift); }

bool raise_can_cap(int q_t, int charge) { return 2 * int64_t(q_t) < charge; }

int share_factor(const Sizes& sz, int q_t) { return raise_can_cap(q_t, batch_hold(sz)) ? 2 : 1; }

// HOST PAGE

std::vector<int> host_quanta(const std::vector<HostTenant>& tenants) {
  std::vector<int> q;
  for (const HostTenant& h : tenants) q.push_back(h.counted() ? turn_quantum(h.rsv) : 0);
  return q;
}

bool host_reg_locked(const HostTenant& h, HostReg reg) {
  if (h.counted()) return true;
  const bool egress_term = reg == HREG_EGR_BASE || reg == HREG_EGR_SIZE || reg == HREG_RATE;
  return egress_term && h.egr_busy;
}

uint32_t ten_status(const std::vector<HostTenant>& tenants) {
  uint32_t v = 0;
  for (size_t t = 0; t < tenants.size(); ++t) {
    if (tenants[t].counted()) v |= 1u << t;
    if (tenants[t].egr_busy) v |= 1u << (8 + t);
  }
  return v;
}

int ring_need(const Sizes& sz, int rate, int q_t, int sum_q, int n) {
  const int64_t others = n - 1;
  const int64_t window = ring_hold(sz) + 2 * others * tile_max(sz) + 2 * int64_t(sum_q - q_t) +
                         others * (cost_max(sz) - 1);
  return ring_fix(sz) + int((int64_t(rate) * window + 255) / 256);
}

// Smallest q >= 1 with factor x rate x (q + others) <= 256 q, or -1 when none.
static int64_t share_q_min(int64_t factor_rate, int64_t others) {
  if (factor_rate >= 256) return factor_rate == 256 && others == 0 ? 1 : -1;
  const int64_t num = factor_rate * others;
  return std::max<int64_t>(1, (num + (256 - factor_rate) - 1) / (256 - factor_rate));
}

int share_rsv_min(const Sizes& sz, int rate, int sum_q_others) {
  // Quanta that a round end can cap pass at twice the rate, the others at the rate.
  const int64_t capped = share_q_min(2 * int64_t(rate), sum_q_others);
  int64_t q = -1;
  if (capped > 0 && share_factor(sz, int(capped)) == 2) {
    q = capped;
  } else {
    const int64_t plain = share_q_min(rate, sum_q_others);
    if (plain > 0) q = std::max<int64_t>(plain, (batch_hold(sz) + 1) / 2);
  }
  if (q < 0 || q > 2047) return -1;
  if (q == 1) return 0;
  return int(q << kQShift);
}

// A partition is the half-open range [first, end); empty ranges never overlap.
struct Span {
  int64_t first = 0, end = 0;
};

static bool overlap(const Span& a, const Span& b) {
  return a.end > a.first && b.end > b.first && a.first < b.end && b.first < a.end;
}

HostVerdict host_check(const Sizes& sz, const std::vector<HostTenant>& after, int sym_cycles) {
  const int n_ten = int(after.size());
  std::vector<int> q = host_quanta(after);
  int n = 0;
  int64_t sum_q = 0, sum_rsv = 0;
  for (int t = 0; t < n_ten; ++t) {
    if (!after[t].counted()) continue;
    ++n;
    sum_q += q[t];
    sum_rsv += after[t].rsv;
  }

  auto refuse = [](int t, const std::string& what) {
    return HostVerdict{false, "tenant " + std::to_string(t) + ": " + what};
  };
  auto spans = [](const HostTenant& h) {
    // Bit 0 of the egress base and size is taken as zero.
    return std::array<Span, 4>{Span{h.aing_base, int64_t(h.aing_base) + h.aing_size},
                               Span{h.ling_base, int64_t(h.ling_base) + h.ling_size},
                               Span{h.egr_base & ~1, int64_t(h.egr_base & ~1) + (h.egr_size & ~1)},
                               Span{h.cmem_base, h.cmem_limit}};
  };
  static const char* const kName[4] = {"antenna ingress", "layer ingress", "egress", "cmem"};
  const int64_t depth[4] = {sz.aing_depth(), sz.ling_depth(), sz.egr_depth(), sz.cmem_depth()};

  for (int t = 0; t < n_ten; ++t) {
    const HostTenant& h = after[t];
    if (!h.enabled) continue;
    const std::array<Span, 4> mine = spans(h);
    for (int p = 0; p < 4; ++p) {
      const bool inside = p == 3 ? h.cmem_base < h.cmem_limit && h.cmem_limit <= depth[p]
                                 : mine[p].first >= 0 && mine[p].end <= depth[p];
      if (!inside) return refuse(t, std::string(kName[p]) + " partition outside its memory");
    }
    for (int u = 0; u < n_ten; ++u) {
      if (u == t || !after[u].holds_egress()) continue;
      const std::array<Span, 4> theirs = spans(after[u]);
      for (int p = 0; p < 4; ++p) {
        const bool held = p == 2 ? after[u].holds_egress() : after[u].counted();
        if (held && overlap(mine[p], theirs[p]))
          return refuse(t, std::string(kName[p]) + " partition overlaps tenant " + std::to_string(u));
      }
    }
    if (h.egr_size < 2) return refuse(t, "EGR_SIZE below 2");
  }

  if (sum_rsv > sym_cycles)
    return HostVerdict{false, "RSV sum " + std::to_string(sum_rsv) + " above SYM_CYCLES " + std::to_string(sym_cycles)};

  for (int t = 0; t < n_ten; ++t) {
    const HostTenant& h = after[t];
    if (!h.enabled) continue;
    const int factor = share_factor(sz, q[t]);
    if (int64_t(h.rate) * sum_q * factor > 256 * int64_t(q[t]))
      return refuse(t, "share check RATE " + std::to_string(h.rate) + " x " + std::to_string(sum_q) + " x " +
                           std::to_string(factor) + " > 256 x " + std::to_string(q[t]));
    const int need = ring_need(sz, h.rate, q[t], int(sum_q), n);
    if (h.aing_size < need) return refuse(t, "AING_SIZE " + std::to_string(h.aing_size) + " below " + std::to_string(need));
    if (h.ling_size < need) return refuse(t, "LING_SIZE " + std::to_string(h.ling_size) + " below " + std::to_string(need));
  }
  return HostVerdict{true, ""};
}

// ARBITRATION BOUNDS

int wait_round_ends(int credit, int q_t) {
  if (credit > 0) return 0;
  return (-credit) / q_t + 1;
}

uint64_t arb_wait_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, const WaitStart& start) {
  const int q_t = std::max(1, quanta[t]);
  const int64_t d = wait_round_ends(start.credit, q_t);
  const int64_t e = start.credit > -q_t ? 1 : d + 1;
  int64_t others = 0;
  for (size_t u = 0; u < quanta.size(); ++u) {
    if (u == t || quanta[u] == 0) continue;
    if (!start.chosen.empty() && !start.chosen[u]) continue;
    others += (d + 1) * quanta[u] + e * (cost_max(sz) - 1);
  }
  return uint64_t(2 * batch_hold(sz)) + start.tile_ops + uint64_t(others) + uint64_t(start.strobes);
}

static int counted(const std::vector<int>& quanta) {
  int n = 0;
  for (int q : quanta) n += q > 0;
  return n;
}

uint64_t arb_wait_table(const Sizes& sz, const std::vector<int>& quanta, size_t t) {
  WaitStart w;
  w.credit = 0;
  w.tile_ops = uint64_t(2 * counted(quanta) * tile_max(sz));
  return arb_wait_bound(sz, quanta, t, w);
}

uint64_t arb_wait_worst(const Sizes& sz, const std::vector<int>& quanta, size_t t) {
  WaitStart w;
  w.credit = -(cost_max(sz) - 1);
  w.tile_ops = uint64_t(2 * counted(quanta) * tile_max(sz));
  w.strobes = 1;
  return arb_wait_bound(sz, quanta, t, w);
}

uint64_t arb_first_op_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t) {
  return arb_wait_worst(sz, quanta, t) + uint64_t(batch_hold(sz));
}

// INGRESS RING BOUND

OwnLoad own_load(const Sizes& sz, const Desc& d, const TenantCfg& cfg) {
  OwnLoad own;
  const int kind = d.type == JOB_DL ? KIND_ZF : d.kind;
  own.symbol_vectors = d.nvec();

  // The most frequent batch size of the job stands for its full batch.
  std::map<int, int> sizes;
  for (int v : job_batches(d, cfg)) ++sizes[v];
  int v_t = 48, most = 0;
  for (const auto& entry : sizes) {
    if (entry.second > most || (entry.second == most && entry.first > v_t)) {
      v_t = entry.first;
      most = entry.second;
    }
  }

  if (kind == KIND_AUTO) {
    own.cycles_per_vector = double(job_cost(sz, d, cfg)) / double(own.symbol_vectors);
    const int b = cfg.prbs_per_group();
    int group_wait = 0;
    for (int prb = 0; prb < b; prb += 4) {
      const int v = 12 * std::min(4, b - prb);
      group_wait += int(tile_term(sz, v, d.iter)) + kTileRt + v;
    }
    own.own_wait = std::min(job_groups(d, cfg), cfg.admm_budget) * group_wait;
    own.largest_charge = int(batch_cost(sz, KIND_ADMM, v_t, d.iter));
  } else {
    const uint32_t c_t = batch_cost(sz, kind, v_t, d.iter);
    own.cycles_per_vector = double(c_t) / double(v_t);
    own.largest_charge = int(c_t);
    if (kind == KIND_ADMM) own.slot_tile_ops = int(tile_term(sz, v_t, d.iter));
  }
  return own;
}

static int64_t ring_window(const Sizes& sz, const std::vector<int>& quanta, size_t t) {
  int64_t sum_q = 0;
  for (int q : quanta) sum_q += q;
  const int64_t others = counted(quanta) - 1;
  return ring_hold(sz) + 2 * others * tile_max(sz) + 2 * (sum_q - quanta[t]) + others * (cost_max(sz) - 1);
}

double own_ring_extra(const Sizes& sz, int rate, const std::vector<int>& quanta, size_t t, const OwnLoad& own) {
  const double r = rate / 256.0;
  int64_t sum_q = 0;
  for (int q : quanta) sum_q += q;
  double extra = 0.0;
  const int charge = own.largest_charge > 0 ? own.largest_charge : batch_hold(sz);
  const double factor = raise_can_cap(quanta[t], charge) ? 2.0 : 1.0;
  const double demand = rate * own.cycles_per_vector * double(sum_q) * factor;
  const double supply = 256.0 * quanta[t];
  if (demand > supply) extra += own.symbol_vectors * (1.0 - supply / demand);
  extra += r * 2.0 * own.slot_tile_ops;
  extra += r * (own.own_wait + own.other_tile_ops);
  return extra;
}

double ring_peak_bound(const Sizes& sz, int rate, const std::vector<int>& quanta, size_t t, const OwnLoad& own) {
  const double base = ring_fix(sz) + rate / 256.0 * double(ring_window(sz, quanta, t));
  return base + own_ring_extra(sz, rate, quanta, t, own);
}

// LATENCY BOUND OF AN UL JOB

// A batch is ready once its last vector is in, and no earlier than its
// predecessor's last op, because a tenant's batches issue in order. Its last
// op then follows within the wait plus its own cost. Every beat of the batch
// is committed by the result latency after that op and leaves one cycle after
// the beat before it at the earliest, waiting up to beat_cycles - 1 more for
// the other tenants on llr_m.
std::vector<BatchBound> ul_latency_bound(const Sizes& sz, const Desc& d, const TenantCfg& cfg,
                                         const std::vector<uint64_t>& vector_cycle,
                                         const LatencyAllowance& allow) {
  std::vector<BatchBound> out;
  const int kind = d.type == JOB_DL ? KIND_ZF : d.kind;
  if (kind == KIND_ADMM || kind == KIND_AUTO) unspecified("result latency of an ADMM batch");
  const int64_t bits_per_vec = 6LL * d.layers * mod_bits(d.mod);
  const int beat_w = sz.llr_beat_w();
  // With the counted quanta the wait is the arbitration bound at any credit, from the offer one
  // cycle after the batch is ready to the first op.
  const uint64_t wait =
      allow.quanta.empty() ? allow.wait : 1 + arb_first_op_bound(sz, allow.quanta, allow.tenant);
  uint64_t issued = 0;
  uint64_t beat_out = 0;
  int beats_out = 0;
  for (const Batch& b : job_batch_list(d, cfg)) {
    BatchBound bb;
    bb.first_vec = b.first_vec;
    bb.nvec = b.nvec;
    const size_t last = size_t(b.first_vec + b.nvec - 1);
    bb.ready = last < vector_cycle.size() ? vector_cycle[last] : 0;
    const uint32_t cost = batch_cost(sz, kind, b.nvec, d.iter);
    issued = std::max(bb.ready, issued) + wait + cost;
    bb.issued = issued;
    const int64_t bits = bits_per_vec * (b.first_vec + b.nvec);
    bb.last_beat = int((bits + beat_w - 1) / beat_w) - 1;
    for (int beat = beats_out; beat <= bb.last_beat; ++beat) {
      beat_out = std::max(issued + allow.pipe, beat_out + 1) + allow.beat_cycles - 1;
    }
    beats_out = bb.last_beat + 1;
    bb.out = beat_out;
    out.push_back(bb);
  }
  return out;
}

// TIME

void AdmitState::strobe(bool slot_stb) {
  ++index;
  if (slot_stb) {
    slot = (slot + 1) & 0xFF;
    sym = 0;
  } else {
    sym = (sym + 1) & 0xF;
  }
}

static int slot_distance(const Desc& d, const AdmitState& st) { return (d.slot - st.slot) & 0xFF; }

int64_t target_index(const Desc& d, const AdmitState& st) {
  const int sym = d.type == JOB_EST ? 0 : d.sym;
  return st.index + 14 * slot_distance(d, st) + sym - st.sym;
}

// SETTINGS OF A JOB AND ITS DEADLINE

JobSettings push_settings(const TenantCfg& committed) {
  JobSettings s;
  s.nprb = committed.nprb;
  s.bundle = committed.bundle;
  s.kinds = committed.kinds;
  s.admm_budget = committed.admm_budget;
  s.ul_deadline = committed.ul_deadline;
  s.dl_lead = committed.dl_lead;
  return s;
}

uint64_t ul_deadline_cycle(uint64_t strobe_of_target, const JobSettings& job) {
  return strobe_of_target + job.ul_deadline + 1;
}

uint64_t lead_point_cycle(uint64_t strobe_before, uint64_t strobe_of_x, const JobSettings& job, uint16_t sym_cycles) {
  const uint64_t early = job.dl_lead >= sym_cycles ? 1 : uint64_t(sym_cycles - job.dl_lead);
  const uint64_t point = strobe_before + early;
  return strobe_of_x != 0 ? std::min(point, strobe_of_x + 1) : point;
}

int64_t dl_charge_interval(int64_t target, const JobSettings& job, uint16_t sym_cycles) {
  return job.dl_lead < sym_cycles ? target - 1 : target - 2;
}

// VALIDATION AND ADMISSION

static int popcount4(unsigned m) {
  int n = 0;
  for (int i = 0; i < 4; ++i) n += (m >> i) & 1u;
  return n;
}

int validate_push(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const HostCfg& host, AdmitState& st) {
  if (!cfg.enabled || st.in_reset) return VE_DISABLED;
  if (d.type == 3) return VE_TYPE;
  if (d.nprb == 0 || d.prb0 + d.nprb > cfg.nprb) return VE_PRB;
  if (d.layers == 0 || d.layers > sz.lay || (d.mask & 0xF) == 0 ||
      d.layers > (sz.ant / 4) * popcount4(d.mask))
    return VE_LAYERS;

  const bool kind_allowed = (cfg.kinds >> d.kind) & 1u;
  const bool kind_suits = d.type == JOB_EST || (d.type == JOB_UL && d.kind != KIND_ZF) ||
                          (d.type == JOB_DL && d.kind == KIND_ZF);
  if (!kind_allowed || !kind_suits) return VE_MODE;
  if (d.type == JOB_UL && (d.kind == KIND_ADMM || d.kind == KIND_AUTO) && (d.iter < 1 || d.iter > 8))
    return VE_ITER;

  const int dist = slot_distance(d, st);
  bool in_window;
  if (d.type == JOB_EST)
    in_window = dist == 1 || dist == 2;
  else if (d.type == JOB_UL)
    in_window = dist <= 2 && d.sym <= 13 && (dist != 0 || d.sym >= st.sym);
  else
    in_window = dist <= 2 && d.sym <= 13 && (dist != 0 || d.sym > st.sym);
  if (!in_window) return VE_WINDOW;

  const int64_t t = target_index(d, st);
  if (d.type == JOB_EST) {
    const int64_t half = (static_cast<int64_t>(cfg.cmem_limit) - cfg.cmem_base) / 2;
    if (bank_words(sz, d, cfg) > half) return VE_CMEM;
  }
  const JobSettings job = push_settings(cfg);
  const int64_t interval = d.type == JOB_DL ? dl_charge_interval(t, job, host.sym_cycles) : t;
  const bool auto_data = d.type != JOB_EST && d.kind == KIND_AUTO;
  TenantCfg costed = cfg;
  if (auto_data) costed.admm_budget = st.autos.data_budget(cfg.admm_budget);
  const uint32_t cost = job_cost(sz, d, costed);
  if (d.type != JOB_EST) {
    auto it = st.charge.find(interval);
    const uint64_t charged = it == st.charge.end() ? 0 : it->second;
    if (charged + cost > cfg.rsv) return VE_ADMIT;
  } else {
    auto it = st.groups.find(t);
    const int charged = it == st.groups.end() ? 0 : it->second;
    if (charged + job_groups(d, cfg) > cfg.fbud) return VE_FBUDGET;
  }
  if (st.queued >= kQueueDepth) return VE_QFULL;
  if (st.unpopped >= kCplDepth) return VE_CQ_ROOM;

  if (d.type == JOB_EST)
    st.groups[t] += job_groups(d, cfg);
  else
    st.charge[interval] += cost;
  if (auto_data) st.last_budget = st.autos.admit_data(st.admitted, cfg.admm_budget);
  if (d.type == JOB_EST && d.kind == KIND_AUTO) st.last_budget = st.autos.admit_est(st.admitted, cfg.admm_budget);
  ++st.admitted;
  ++st.queued;
  ++st.unpopped;
  return VE_NONE;
}

// BANKS

int BankTable::bank_base(const TenantCfg& cfg, int bank) {
  const int half = cfg.cmem_limit > cfg.cmem_base ? (cfg.cmem_limit - cfg.cmem_base) / 2 : 0;
  return cfg.cmem_base + (bank ? half : 0);
}

int BankTable::newer() const {
  const int d = (bank[0].tag - bank[1].tag) & 0xFF;
  if (d >= 1 && d <= 127) return 0;
  if (d >= 129) return 1;
  return last;
}

int BankTable::claim(int slot, const Desc& est, int bundle) {
  bool free[2];
  for (int b = 0; b < 2; ++b) free[b] = bank[b].refs == 0 && bank[b].state != BUILDING;
  int pick = -1;
  if (free[0] && free[1]) {
    const bool r0 = bank[0].state == READY, r1 = bank[1].state == READY;
    if (r0 && r1)
      pick = 1 - newer();
    else if (r0 != r1)
      pick = r0 ? 1 : 0;
    else
      pick = 0;
  } else if (free[0]) {
    pick = 0;
  } else if (free[1]) {
    pick = 1;
  }
  if (pick < 0) return -1;
  Entry& e = bank[pick];
  e.state = BUILDING;
  e.tag = slot & 0xFF;
  e.kind = est.kind;
  e.layers = est.layers;
  e.mask = est.mask;
  e.bundle = bundle;
  e.prb0 = est.prb0;
  e.nprb = est.nprb;
  e.refs = 0;
  return pick;
}

void BankTable::ready(int b) {
  if (bank[b].state != BUILDING) return;
  bank[b].state = READY;
  last = b;
}

void BankTable::cancel(int b) {
  if (bank[b].state == BUILDING) bank[b].state = EMPTY;
}

int BankTable::bind(int slot) {
  bool cand[2];
  for (int b = 0; b < 2; ++b) cand[b] = bank[b].state == READY && ((slot - bank[b].tag) & 0xFF) < 128;
  int pick = -1;
  if (cand[0] && cand[1])
    pick = newer();
  else if (cand[0])
    pick = 0;
  else if (cand[1])
    pick = 1;
  if (pick >= 0) ++bank[pick].refs;
  return pick;
}

void BankTable::release(int b) {
  if (bank[b].refs > 0) --bank[b].refs;
}

void BankTable::reset() {
  bank[0] = Entry();
  bank[1] = Entry();
}

int bind_status(const Desc& d, int job_bundle, const BankTable::Entry* bank) {
  if (bank == nullptr) return ST_NOT_READY;
  const bool covers = bank->prb0 <= d.prb0 && d.prb0 + d.nprb <= bank->prb0 + bank->nprb;
  if (bank->kind != d.kind || bank->layers != d.layers || bank->mask != (d.mask & 0xF) ||
      bank->bundle != job_bundle || !covers)
    return ST_MALFORMED;
  return ST_OK;
}

}  // namespace mtr
