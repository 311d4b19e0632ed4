#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "check.h"
#include "mtr_model.h"

using namespace mtr;

// ARRAY, ADMM SLOTS AND DEMAPPER, CYCLE BY CYCLE
//
// The issue stage, the two tile shadow sets, the tile ops of mtr_admm, the owner of every free
// demapper cycle and the drain offers follow the scheduling and ADMM sections. Each tenant's next
// batch or drain offer goes to the model's TurnArbiter, and a chosen drain queues as a hold item.
// Egress room, soft resets and record drops are not simulated.

namespace {

constexpr int kApplyLatency = 9;   // full op or hold slot to its demapper cycle
constexpr int kDemapLatency = 9;   // adm_dm_valid to dm_io_valid
constexpr int kFinalWrite = 11;    // last tile op to the first drain cycle of its slot
constexpr uint64_t kNever = ~0ull;

struct SimTenantSpec {
  TenantCfg cfg;                   // rsv, rate, bundle and ADMM budget
  std::function<Desc(Rng&, int)> job;
  bool backlogged = false;         // every vector in at once, jobs back to back
  bool late = false;               // arrivals skip a quarter of their tokens
  int auto_admm_percent = 50;      // AUTO: chance of an ADMM group within the budget
};

struct SimResult {
  uint64_t slots = 0, chosen_turns = 0, slack_turns = 0, interior_turns = 0;
  uint64_t turn_checks = 0, turn_over = 0, wait_over = 0;
  uint64_t job_end_checks = 0, job_end_over = 0, term_checks = 0, term_over = 0;
  int64_t turn_margin = INT64_MAX, job_end_margin = INT64_MAX, term_margin = INT64_MAX;
  uint64_t longest_turn_wait = 0;
  uint64_t count_checks = 0, count_differ = 0, offer_checks = 0, offer_differ = 0;
  uint64_t back_to_back = 0;       // choices in consecutive cycles
  uint64_t stale_twice = 0;        // the same tenant chosen in consecutive cycles on one registered credit
  int least_credit = 0;
  uint64_t waits = 0, wait_over_arb = 0, hold_checks = 0, hold_over = 0, out_checks = 0, out_over = 0;
  int64_t hold_margin = INT64_MAX;
  int64_t wait_margin = INT64_MAX;
  std::vector<int64_t> ring_peak;
  std::vector<uint64_t> latest_end;  // per tenant, latest last op or final vector after the job's push
  std::vector<uint64_t> latest_op;   // per tenant, latest last op after the job's push
  std::vector<std::pair<uint64_t, int>> first_ops;  // first op of every ADMM batch: cycle, tenant
  int most_waiting = 0;            // started ADMM batches waiting for their first tile op at once
  int most_waiting_own = 0;        // the same for one tenant
  uint64_t set_overfull = 0;       // records loaded with no tile shadow set free
  uint64_t set_out_of_order = 0;   // first tile ops that found another batch's set oldest
};

enum SlotState { SLOT_IDLE, SLOT_RESERVED, SLOT_FILLING, SLOT_ITERATING, SLOT_DRAINING };

struct SimJob {
  int id = 0;
  Desc desc;
  TenantCfg cfg;
  std::vector<Batch> batches;
  std::vector<bool> group_admm;    // AUTO: ADMM groups of the job
  int64_t base = 0;                // first vector in the tenant's stream
  size_t next = 0;                 // next batch to choose
  uint32_t drain_charged = 0;
  int admm_left = 0;               // ADMM batches chosen and not yet drained
  uint64_t last_tile = 0;
  uint64_t last_final = 0;
  int older = 0, last = 0;         // vectors of the last two batches
  bool turn = false;               // a drain turn of the job was chosen
  uint64_t pushed_at = 0;
  uint64_t last_op = 0;            // last matched-filter or MMSE op
};

struct SimSlot {
  int state = SLOT_IDLE;
  int job = -1;
  size_t batch = 0;
  int v = 0, iter = 1;
  int mf_seen = 0;
  uint64_t last_mf = 0;
  int remaining = 0;
  uint64_t drain_from = kNever;
  uint64_t finished = 0;           // order of finishing the iterations
  uint64_t last_tile = 0;
  uint64_t first_tile = kNever;
  int tiles_issued = 0;
  bool turn = false;
  uint64_t offer_from = 0;         // first cycle of the offer of its turn
  int turn_vectors = 0;
  bool reserved = false;
  uint64_t out_bound = 0;          // last vector on dm_io_valid by the drain bound, 0 when not checked
};

struct SimTenant {
  SimTenantSpec spec;
  std::vector<SimJob> jobs;
  size_t head = 0;                 // first job with a batch not yet chosen
  int64_t arrived = 0, pushed = 0, popped = 0;
  double tokens = 0;
  int64_t symbol_left = 0;
  SimSlot slot[2];
  bool hold_busy = false;
  int drain_cnt = 0, drain_slot = -1;       // registered adm_sch_drain_cnt and its slot
  int items = 0;
  int items_before = 0;            // items at the start of the cycle, so the cycle of a last op counts
  int items_earlier = 0;           // the same one cycle before
  int offer_slot = -1;             // slot and job of the drain offer of the last cycle
  int offer_job = -1;
  uint64_t offer_from = 0;
  int64_t ring_peak = 0;
  bool waiting = false;            // a wait of the arbitration section is open
  uint64_t chosen_wait_from = 0;   // c0 and W of the wait that ended in the last choice, 0 without
  uint64_t chosen_wait_bound = 0;
  WaitStart wait;
  uint64_t wait_from = 0;
  std::vector<bool> chosen_in_wait;
};

struct Item {
  bool hold = false;
  uint64_t from = 0;               // a hold takes slots from the cycle after its choice
  uint64_t last_slot_bound = 0;    // c0 + W + L of the drain bound, 0 when not checked
  int tenant = 0;
  int kind = KIND_MMSE;            // KIND_AUTO until the prefetch reports
  int v = 0, iter = 1, job = -1;
  size_t batch = 0;
  int aslot = -1;
  int drain_slot = -1;
  uint64_t prefetched = 0;         // cycle of ap_sch_pf_done
  int issued = 0;
  bool started = false;
};

struct TileSchedule {
  int tenant = -1, aslot = -1;
  int ops = 0, iter = 1;
  int i = 0, j = 0;                // next tile op
  std::vector<uint64_t> prev;      // issue cycle of op j in the previous iteration
};

// A tile shadow set loaded with the record of a batch of an ADMM or AUTO bank, counted from the
// choice because the prefetch holds ap_sch_pf_tready low until it ends.
struct TileShadow {
  int tenant = -1, aslot = -1;
  uint64_t free_from = kNever;
};

struct MfResult {
  uint64_t at = 0;
  int tenant = 0, aslot = 0;
};

class DrainSim {
 public:
  DrainSim(const Sizes& sz, const std::vector<SimTenantSpec>& specs, uint64_t seed, int sym_cycles,
           int tile_sets = 2)
      : sz_(sz), rng_(seed), sym_(sym_cycles), tile_sets_(tile_sets), arb_(sz, rsv_of(specs)) {
    for (const SimTenantSpec& s : specs) {
      SimTenant t;
      t.spec = s;
      ten_.push_back(t);
      quanta_.push_back(turn_quantum(s.cfg.rsv));
    }
    pf_lead_ = prefetch_cycles(sz, KIND_ADMM) + 4;
  }

  SimResult run(uint64_t cycles);
  const std::vector<int>& quanta() const { return quanta_; }

 private:
  static std::vector<int> rsv_of(const std::vector<SimTenantSpec>& specs) {
    std::vector<int> r;
    for (const SimTenantSpec& s : specs) r.push_back(s.cfg.rsv);
    return r;
  }

  void push_job(int t);
  void arrivals(int t);
  bool candidate(int t, ArbCandidate& c, const SimJob** job) const;
  bool pf_ready(uint64_t c) const;
  bool pf_tready(uint64_t c) const;
  int waiting_first_tile(int t) const;
  void free_tile_set(int t, int aslot, uint64_t c, bool first_tile);
  bool tile_ready(uint64_t c) const;
  void array_slot(uint64_t c);
  void demapper(uint64_t c);
  std::vector<std::pair<int, int>> drain_counts(uint64_t c) const;
  std::vector<int> model_drain_counts(uint64_t c) const;
  int oldest_draining(int t, uint64_t c) const;
  void slot_done(int t, int s, uint64_t c);
  void choose(int t, const ArbChoice& ch, uint64_t c);

  Sizes sz_;
  Rng rng_;
  int sym_;
  int tile_sets_;
  TurnArbiter arb_;
  std::vector<SimTenant> ten_;
  std::vector<int> quanta_;
  int pf_lead_ = 36;

  std::deque<Item> queue_;
  std::deque<TileSchedule> iterating_;
  std::deque<MfResult> mf_;
  uint64_t last_first_op_ = 0;
  bool any_first_op_ = false;
  int last_owner_ = -1;
  std::deque<TileShadow> shadow_;  // in load order
  uint64_t finish_order_ = 0;
  uint64_t last_choice_ = 0;
  bool any_choice_ = false;
  int last_tenant_ = -1;
  uint64_t now_ = 0;
  std::vector<int> owner_;         // per array cycle: tenant, -1 without owner, -2 an MMSE op
  std::vector<ArbCandidate> offered_;
  std::vector<int> offered_slot_, offered_job_;
  std::vector<uint64_t> offered_from_;
  SimResult result_;
};

void DrainSim::push_job(int t) {
  SimTenant& tn = ten_[size_t(t)];
  SimJob j;
  j.id = int(tn.jobs.size());
  j.desc = tn.spec.job(rng_, j.id);
  j.cfg = tn.spec.cfg;
  j.batches = job_batch_list(j.desc, j.cfg);
  j.base = tn.pushed;
  if (j.desc.kind == KIND_AUTO) {
    const int groups = job_groups(j.desc, j.cfg);
    j.group_admm.assign(size_t(groups), false);
    int used = 0;
    for (int g = 0; g < groups; ++g) {
      if (used < j.cfg.admm_budget && rng_.below(100) < tn.spec.auto_admm_percent) {
        j.group_admm[size_t(g)] = true;
        ++used;
      }
    }
  }
  tn.pushed += j.desc.nvec();
  j.pushed_at = now_;
  tn.jobs.push_back(j);
}

void DrainSim::arrivals(int t) {
  SimTenant& tn = ten_[size_t(t)];
  if (tn.spec.backlogged) {
    while (tn.jobs.size() - tn.head < 3) push_job(t);
    tn.arrived = tn.pushed;
    return;
  }
  // Peak rate r with bursts of up to one batch above it.
  const double r = tn.spec.cfg.rate / 256.0;
  tn.tokens = std::min(48.0 + 1.0, tn.tokens + r);
  if (tn.symbol_left > 0 && tn.tokens >= 1.0 && tn.arrived < tn.pushed) {
    if (!tn.spec.late || rng_.below(4) != 0) {
      tn.tokens -= 1.0;
      ++tn.arrived;
      --tn.symbol_left;
    }
  }
  tn.ring_peak = std::max(tn.ring_peak, tn.arrived - tn.popped);
}

bool DrainSim::candidate(int t, ArbCandidate& c, const SimJob** job) const {
  const SimTenant& tn = ten_[size_t(t)];
  c = ArbCandidate();
  *job = nullptr;
  if (tn.head >= tn.jobs.size()) return false;
  const SimJob& j = tn.jobs[tn.head];
  const Batch& b = j.batches[j.next];
  *job = &j;
  c.kind = j.desc.kind;
  c.nvec = b.nvec;
  c.iter = j.desc.iter;
  const bool vectors = tn.arrived >= j.base + b.first_vec + b.nvec;
  int in_use = 0;
  for (const SimSlot& s : tn.slot) in_use += s.state != SLOT_IDLE;
  bool slot_ok = in_use == 0;
  const bool tile_ok = pf_ready(now_) && pf_tready(now_) && waiting_first_tile(t) == 0;
  if (j.desc.kind == KIND_ADMM) slot_ok = in_use < 2 && tile_ok;
  if (j.desc.kind == KIND_AUTO) slot_ok = in_use == 0 && tile_ok;
  c.valid = vectors && slot_ok;
  return c.valid;
}

// No batch waits for its prefetch or its first op, and the full shadow set was swapped in two
// cycles ago at least.
bool DrainSim::pf_ready(uint64_t c) const {
  for (const Item& it : queue_) {
    if (!it.hold && !it.started) return false;
  }
  return !any_first_op_ || c >= last_first_op_ + 2;
}

bool DrainSim::pf_tready(uint64_t c) const {
  int used = 0;
  for (const TileShadow& s : shadow_) used += s.free_from > c;
  return used < tile_sets_;
}

// Started ADMM batches of tenant t still waiting for their first tile op, which counts from the
// cycle after it as ap_sch_pf_tready does.
int DrainSim::waiting_first_tile(int t) const {
  int n = 0;
  for (const SimSlot& s : ten_[size_t(t)].slot)
    n += s.state >= SLOT_FILLING && (s.first_tile == kNever || s.first_tile >= now_);
  return n;
}

// A first tile op takes the oldest loaded set, which must be its own batch's. An AUTO batch whose
// record is MMSE frees the set counted for it.
void DrainSim::free_tile_set(int t, int aslot, uint64_t c, bool first_tile) {
  for (TileShadow& s : shadow_) {
    if (s.free_from != kNever) continue;
    if (s.tenant == t && s.aslot == aslot) {
      s.free_from = c + 1;
      return;
    }
    if (first_tile) break;
  }
  ++result_.set_out_of_order;
}

int DrainSim::oldest_draining(int t, uint64_t c) const {
  const SimTenant& tn = ten_[size_t(t)];
  int best = -1;
  for (int s = 0; s < 2; ++s) {
    const SimSlot& sl = tn.slot[s];
    if (sl.state == SLOT_DRAINING && sl.drain_from <= c && (best < 0 || sl.finished < tn.slot[best].finished))
      best = s;
  }
  return best;
}

bool DrainSim::tile_ready(uint64_t c) const {
  if (iterating_.empty()) return false;
  const TileSchedule& ts = iterating_.front();
  const SimSlot& sl = ten_[size_t(ts.tenant)].slot[ts.aslot];
  if (sl.state != SLOT_ITERATING) return false;
  if (ts.i == 0) return ts.j > 0 || sl.last_mf + 2 <= c;
  return ts.prev[size_t(ts.j)] + uint64_t(kTileRt) <= c;
}

void DrainSim::slot_done(int t, int s, uint64_t c) {
  SimTenant& tn = ten_[size_t(t)];
  SimSlot& sl = tn.slot[s];
  SimJob& j = tn.jobs[size_t(sl.job)];
  const uint64_t out = c + kDemapLatency;
  ++result_.slots;
  if (sl.turn && sl.reserved) {
    // DRAIN TURN
    // The offer given in a cycle is registered in the next, its first cycle c0.
    const uint64_t bound = drain_turn_bound(sz_, quanta_, size_t(t), sl.turn_vectors);
    const uint64_t took = out - (sl.offer_from + 1);
    if (sl.out_bound != 0) {
      ++result_.out_checks;
      if (out > sl.out_bound && ++result_.out_over <= 3)
        std::printf("note: drain of tenant %d, L %d: last vector in %llu, bound %llu\n", t, sl.turn_vectors,
                    (unsigned long long)out, (unsigned long long)sl.out_bound);
    }
    ++result_.turn_checks;
    result_.longest_turn_wait = std::max(result_.longest_turn_wait, took);
    result_.turn_margin = std::min<int64_t>(result_.turn_margin, int64_t(bound) - int64_t(took));
    if (took > bound && ++result_.turn_over <= 3)
      std::printf("note: drain turn of tenant %d, L %d: %llu cycles from its offer, bound %llu\n", t, sl.turn_vectors,
                  (unsigned long long)took, (unsigned long long)bound);
    const uint64_t wbound = drain_wait_bound(sz_, quanta_, size_t(t), sl.v);
    if (out - sl.last_tile > wbound && ++result_.wait_over <= 3)
      std::printf("note: drain of tenant %d, v %d: %llu cycles from its last tile op, bound %llu\n", t, sl.v,
                  (unsigned long long)(out - sl.last_tile), (unsigned long long)wbound);
  } else if (sl.turn) {
    ++result_.slack_turns;
  }
  j.last_final = std::max(j.last_final, out);
  sl = SimSlot();

  if (--j.admm_left > 0 || j.next < j.batches.size()) return;

  // JOB END
  const uint32_t term = drain_term(sz_, j.desc, j.cfg);
  ++result_.term_checks;
  if (j.drain_charged > 0) result_.term_margin = std::min<int64_t>(result_.term_margin, int64_t(term) - j.drain_charged);
  if (j.drain_charged > term && ++result_.term_over <= 3)
    std::printf("note: job %d of tenant %d (kind %d, %d PRBs from %d, K %d): drain turns of %u against the term %u\n",
                j.id, t, j.desc.kind, j.desc.nprb, j.desc.prb0, j.desc.iter, j.drain_charged, term);
  if (j.desc.kind != KIND_ADMM || !j.turn) return;
  const uint64_t bound = job_end_drain_bound(sz_, quanta_, size_t(t), j.older, j.last);
  const uint64_t took = j.last_final - j.last_tile;
  ++result_.job_end_checks;
  result_.job_end_margin = std::min<int64_t>(result_.job_end_margin, int64_t(bound) - int64_t(took));
  if (took > bound && ++result_.job_end_over <= 3)
    std::printf("note: end of job %d of tenant %d: %llu cycles from its last tile op, bound %llu\n", j.id, t,
                (unsigned long long)took, (unsigned long long)bound);
}

void DrainSim::demapper(uint64_t c) {
  if (c < uint64_t(kApplyLatency)) return;
  const int owner = owner_[size_t(c - kApplyLatency)];
  if (owner == -2) return;
  int t = owner;
  int s = owner >= 0 ? oldest_draining(owner, c) : -1;
  if (s < 0) {
    uint64_t best = kNever;
    for (int u = 0; u < int(ten_.size()); ++u) {
      const int k = oldest_draining(u, c);
      if (k >= 0 && ten_[size_t(u)].slot[k].finished < best) {
        best = ten_[size_t(u)].slot[k].finished;
        t = u;
        s = k;
      }
    }
  }
  if (s < 0) return;
  if (--ten_[size_t(t)].slot[s].remaining == 0) slot_done(t, s, c);
}

// Registered drain count of every tenant: the remaining final vectors of its oldest draining slot
// less its own free cycles between the slot tag and the demapper.
std::vector<std::pair<int, int>> DrainSim::drain_counts(uint64_t c) const {
  std::vector<std::pair<int, int>> out;
  for (int t = 0; t < int(ten_.size()); ++t) {
    const int s = oldest_draining(t, c + 1);
    if (s < 0) {
      out.push_back({0, -1});
      continue;
    }
    int flight = 0;
    for (uint64_t k = c + 1 >= uint64_t(kApplyLatency) ? c + 1 - kApplyLatency : 0; k <= c; ++k)
      flight += owner_[size_t(k)] == t;
    // Tile ops of the other slot still to issue are owned cycles to come, ahead of any full op.
    const SimSlot& other = ten_[size_t(t)].slot[1 - s];
    int tile_left = 0;
    if (other.state == SLOT_FILLING || other.state == SLOT_ITERATING) {
      tile_left = other.iter * ((other.v + tiles(sz_) - 1) / tiles(sz_)) - other.tiles_issued;
    }
    out.push_back({std::max(0, ten_[size_t(t)].slot[s].remaining - flight - tile_left), s});
  }
  return out;
}

// The same counts through the model's admm_drain_count, from the slot states of the cycle.
std::vector<int> DrainSim::model_drain_counts(uint64_t c) const {
  std::vector<DrainSlot> slots;
  for (const SimTenant& tn : ten_) {
    for (const SimSlot& sl : tn.slot) {
      DrainSlot d;
      if (sl.state == SLOT_DRAINING && sl.drain_from <= c + 1) {
        d.left = sl.remaining;
        d.since = sl.finished;
      }
      if (sl.state == SLOT_FILLING || sl.state == SLOT_ITERATING)
        d.tile_ops = sl.iter * ((sl.v + tiles(sz_) - 1) / tiles(sz_)) - sl.tiles_issued;
      slots.push_back(d);
    }
  }
  std::vector<int> out;
  for (int t = 0; t < int(ten_.size()); ++t) {
    int flight = 0;
    for (uint64_t k = c + 1 >= uint64_t(kApplyLatency) ? c + 1 - kApplyLatency : 0; k <= c; ++k)
      flight += owner_[size_t(k)] == t;
    out.push_back(admm_drain_count(slots, t, flight, false, nullptr));
  }
  return out;
}

void DrainSim::array_slot(uint64_t c) {
  // TILE OP
  if (tile_ready(c)) {
    TileSchedule& ts = iterating_.front();
    SimSlot& sl = ten_[size_t(ts.tenant)].slot[ts.aslot];
    if (ts.i == 0 && ts.j == 0) {
      free_tile_set(ts.tenant, ts.aslot, c, true);
      sl.first_tile = c;
    }
    owner_.push_back(ts.tenant);
    ts.prev[size_t(ts.j)] = c;
    sl.last_tile = c;
    ++sl.tiles_issued;
    if (++ts.j == ts.ops) {
      ts.j = 0;
      if (++ts.i == ts.iter) {
        sl.state = SLOT_DRAINING;
        sl.drain_from = c + kFinalWrite;
        sl.finished = ++finish_order_;
        SimJob& j = ten_[size_t(ts.tenant)].jobs[size_t(sl.job)];
        j.last_tile = std::max(j.last_tile, c);
        iterating_.pop_front();
      }
    }
    return;
  }

  // ISSUE STAGE
  if (!queue_.empty()) {
    Item& it = queue_.front();
    SimTenant& tn = ten_[size_t(it.tenant)];
    if (it.hold && it.from <= c) {
      owner_.push_back(it.tenant);
      last_owner_ = it.tenant;
      if (++it.issued == it.v) {
        if (it.last_slot_bound != 0) {
          ++result_.hold_checks;
          result_.hold_margin = std::min<int64_t>(result_.hold_margin, int64_t(it.last_slot_bound) - int64_t(c));
          if (c > it.last_slot_bound && ++result_.hold_over <= 3)
            std::printf("note: hold of tenant %d, L %d: last slot in %llu, bound %llu\n", it.tenant, it.v,
                        (unsigned long long)c, (unsigned long long)it.last_slot_bound);
        }
        --tn.items;
        tn.hold_busy = false;
        queue_.pop_front();
      }
      return;
    }
    if (it.hold) {
      owner_.push_back(last_owner_);
      return;
    }
    const bool spaced = !any_first_op_ || c >= last_first_op_ + uint64_t(span_cycles(sz_));
    if (it.started || (it.prefetched < c && spaced)) {
      if (!it.started) {
        it.started = true;
        last_first_op_ = c;
        any_first_op_ = true;
        if (it.kind == KIND_ADMM) {
          result_.first_ops.push_back({c, it.tenant});
          SimSlot& sl = tn.slot[it.aslot];
          sl.state = SLOT_FILLING;
          sl.job = it.job;
          sl.batch = it.batch;
          sl.v = it.v;
          sl.iter = it.iter;
          sl.remaining = it.v;
          TileSchedule ts;
          ts.tenant = it.tenant;
          ts.aslot = it.aslot;
          ts.ops = (it.v + tiles(sz_) - 1) / tiles(sz_);
          ts.iter = it.iter;
          ts.prev.assign(size_t(ts.ops), 0);
          iterating_.push_back(ts);
        }
      }
      ++tn.popped;
      tn.jobs[size_t(it.job)].last_op = c;
      owner_.push_back(it.kind == KIND_ADMM ? it.tenant : -2);
      last_owner_ = it.tenant;
      if (it.kind == KIND_ADMM) mf_.push_back({c + kApplyLatency, it.tenant, it.aslot});
      if (++it.issued == it.v) {
        --tn.items;
        queue_.pop_front();
      }
      return;
    }
  }
  owner_.push_back(last_owner_);
}

void DrainSim::choose(int t, const ArbChoice& ch, uint64_t c) {
  SimTenant& tn = ten_[size_t(t)];
  const ArbCandidate& o = offered_[size_t(t)];
  Item it;
  it.tenant = t;
  if (o.drain) {
    // HOLD ITEM
    it.hold = true;
    it.v = o.nvec;
    it.from = c + 1;
    if (tn.chosen_wait_from != 0 && ch.reserved)
      it.last_slot_bound = tn.chosen_wait_from + tn.chosen_wait_bound + uint64_t(o.nvec);
    it.drain_slot = offered_slot_[size_t(t)];
    tn.hold_busy = true;
    SimJob& j = tn.jobs[size_t(offered_job_[size_t(t)])];
    j.drain_charged += uint32_t(o.nvec);
    j.turn = true;
    ++result_.chosen_turns;
    // The slot may have finished in the cycle of the choice; the charge stands.
    SimSlot& sl = tn.slot[it.drain_slot];
    if (sl.state == SLOT_DRAINING && sl.job == j.id) {
      const bool before_smaller = sl.batch + 1 < j.batches.size() && j.batches[sl.batch + 1].nvec < sl.v;
      if (j.desc.kind == KIND_ADMM && sl.batch + 2 < j.batches.size() && !before_smaller) ++result_.interior_turns;
      sl.turn = true;
      sl.turn_vectors = o.nvec;
      sl.reserved = ch.reserved;
      sl.offer_from = offered_from_[size_t(t)];
      sl.out_bound = it.last_slot_bound != 0 ? it.last_slot_bound + kHoldToResult : 0;
    }
  } else {
    SimJob& j = tn.jobs[tn.head];
    const Batch& b = j.batches[j.next];
    it.kind = j.desc.kind;
    it.v = b.nvec;
    it.iter = j.desc.iter;
    it.job = j.id;
    it.batch = j.next;
    const int words = sz_.rec_words() + (j.desc.kind == KIND_MMSE ? 0 : side_words(sz_));
    it.prefetched = c + 1 + uint64_t(words) + 4;
    if (j.desc.kind == KIND_ADMM || j.desc.kind == KIND_AUTO) {
      it.aslot = tn.slot[0].state == SLOT_IDLE ? 0 : 1;
      tn.slot[it.aslot].state = SLOT_RESERVED;
      tn.slot[it.aslot].v = b.nvec;
      tn.slot[it.aslot].iter = j.desc.iter;
      if (!pf_tready(c + 1)) ++result_.set_overfull;
      shadow_.push_back(TileShadow{t, it.aslot, kNever});
      const bool admm = j.desc.kind == KIND_ADMM || j.group_admm[size_t(b.group - j.batches[0].group)];
      if (admm) {
        ++j.admm_left;
        if (j.next + 2 == j.batches.size()) j.older = b.nvec;
        if (j.next + 1 == j.batches.size()) j.last = b.nvec;
      }
    }
    if (++j.next == j.batches.size()) ++tn.head;
  }
  ++tn.items;
  queue_.push_back(it);
}

SimResult DrainSim::run(uint64_t cycles) {
  const int n = int(ten_.size());
  offered_.assign(size_t(n), ArbCandidate());
  offered_slot_.assign(size_t(n), -1);
  offered_job_.assign(size_t(n), -1);
  offered_from_.assign(size_t(n), 0);
  owner_.reserve(size_t(cycles) + 16);

  for (uint64_t c = 0; c < cycles; ++c) {
    now_ = c;
    ArbInputs in;
    in.candidate.assign(size_t(n), ArbCandidate());
    in.auto_report.assign(size_t(n), AUTO_NONE);
    in.withhold.assign(size_t(n), false);
    in.sym_stb = c % uint64_t(sym_) == 0;
    while (!shadow_.empty() && shadow_.front().free_from <= c) shadow_.pop_front();

    // SYMBOL AND ARRIVALS
    if (in.sym_stb) {
      for (int t = 0; t < n; ++t) {
        SimTenant& tn = ten_[size_t(t)];
        if (tn.spec.backlogged) continue;
        push_job(t);
        tn.symbol_left += tn.jobs.back().desc.nvec();
      }
    }
    for (int t = 0; t < n; ++t) {
      arrivals(t);
      ten_[size_t(t)].items_earlier = ten_[size_t(t)].items_before;
      ten_[size_t(t)].items_before = ten_[size_t(t)].items;
    }

    // ARRAY SLOT, MATCHED-FILTER RESULTS, DEMAPPER
    array_slot(c);
    while (!mf_.empty() && mf_.front().at <= c) {
      const MfResult r = mf_.front();
      mf_.pop_front();
      SimSlot& sl = ten_[size_t(r.tenant)].slot[r.aslot];
      if (++sl.mf_seen == sl.v) {
        sl.state = SLOT_ITERATING;
        sl.last_mf = c;
      }
    }
    demapper(c);
    {
      int waiting = 0;
      for (int t = 0; t < n; ++t) {
        const int own = waiting_first_tile(t);
        result_.most_waiting_own = std::max(result_.most_waiting_own, own);
        waiting += own;
      }
      result_.most_waiting = std::max(result_.most_waiting, waiting);
    }

    // AUTO REPORT
    for (Item& it : queue_) {
      if (it.hold || it.kind != KIND_AUTO || it.prefetched != c) continue;
      SimTenant& tn = ten_[size_t(it.tenant)];
      const SimJob& j = tn.jobs[size_t(it.job)];
      const bool admm = j.group_admm[size_t(j.batches[it.batch].group - j.batches[0].group)];
      in.auto_report[size_t(it.tenant)] = admm ? AUTO_ADMM : AUTO_MMSE;
      it.kind = admm ? KIND_ADMM : KIND_MMSE;
      if (!admm) {
        tn.slot[it.aslot].state = SLOT_IDLE;
        free_tile_set(it.tenant, it.aslot, c, false);
        it.aslot = -1;
      }
    }

    // CHOICE POINT
    // The stage holds the current item, queued hold items and at most one committed batch. The next
    // item is chosen with no batch committed, the current item past its first op, and at most
    // PF_LEAD slots left in the current item and the queued holds.
    {
      bool committed = false;
      int left = 0;
      for (size_t k = 0; k < queue_.size(); ++k) {
        const Item& it = queue_[k];
        if (!it.hold && !it.started) committed = true;
        left += it.v - it.issued;
      }
      in.choice_point = !committed && left <= pf_lead_;
    }

    // CANDIDATES AND DRAIN OFFERS
    for (int t = 0; t < n; ++t) {
      SimTenant& tn = ten_[size_t(t)];
      const SimJob* j = nullptr;
      ArbCandidate cand;
      int offer = -1;
      if (candidate(t, cand, &j)) {
        in.candidate[size_t(t)] = cand;
      } else if (tn.drain_slot >= 0 && tn.drain_cnt > 0 && !tn.hold_busy && tn.items == 0 && tn.items_before == 0 &&
                 tn.items_earlier == 0 &&
                 tn.slot[tn.drain_slot].state == SLOT_DRAINING) {
        bool free_slot = false;
        for (const SimSlot& sl : tn.slot) free_slot = free_slot || sl.state == SLOT_IDLE;
        const bool own_job_next = j != nullptr && j->desc.kind == KIND_ADMM &&
                                  j->id == tn.slot[tn.drain_slot].job && free_slot;
        if (!own_job_next) {
          ArbCandidate d;
          d.valid = true;
          d.drain = true;
          d.kind = KIND_ADMM;
          d.nvec = tn.drain_cnt;
          in.candidate[size_t(t)] = d;
          offer = tn.drain_slot;
        }
      }
      {
        DrainOfferState st;
        st.count = tn.drain_slot >= 0 && tn.slot[tn.drain_slot].state == SLOT_DRAINING ? tn.drain_cnt : 0;
        st.hold_pending = tn.hold_busy;
        st.item_now = tn.items > 0 || tn.items_before > 0;
        st.item_before = tn.items_earlier > 0;
        st.batch_ready = in.candidate[size_t(t)].valid && !in.candidate[size_t(t)].drain;
        bool free_slot = false;
        for (const SimSlot& sl : tn.slot) free_slot = free_slot || sl.state == SLOT_IDLE;
        st.same_job_free = j != nullptr && j->desc.kind == KIND_ADMM && tn.drain_slot >= 0 &&
                           j->id == tn.slot[tn.drain_slot].job && free_slot;
        const int want = offer >= 0 ? in.candidate[size_t(t)].nvec : 0;
        ++result_.offer_checks;
        if (drain_offer(st) != want && ++result_.offer_differ <= 3)
          std::printf("note: drain offer of tenant %d in %llu: %d, drain_offer %d\n", t, (unsigned long long)c, want,
                      drain_offer(st));
      }
      const int offer_job = offer >= 0 ? tn.slot[offer].job : -1;
      if (offer < 0) tn.offer_from = 0;
      else if (tn.offer_slot != offer || tn.offer_job != offer_job || tn.offer_from == 0) tn.offer_from = c;
      tn.offer_slot = offer;
      tn.offer_job = offer_job;
    }

    // WAIT START AND END
    bool any_reserved = false;
    for (int t = 0; t < n; ++t) any_reserved = any_reserved || (arb_.offered(t) && arb_.offered_reserved(t));
    uint64_t a0 = 0;
    for (const SimTenant& tn : ten_) {
      for (const SimSlot& sl : tn.slot) {
        if (sl.state == SLOT_RESERVED || sl.state == SLOT_FILLING || sl.state == SLOT_ITERATING)
          a0 += uint64_t(sl.iter * ((sl.v + tiles(sz_) - 1) / tiles(sz_)) - sl.tiles_issued);
      }
    }
    for (int t = 0; t < n; ++t) {
      SimTenant& tn = ten_[size_t(t)];
      const bool in_class = arb_.offered(t) && arb_.offered_reserved(t) == any_reserved;
      if (!in_class) {
        // A withheld offer after a strobe keeps the wait; anything else ends it unchecked.
        const bool strobe_before = c > 0 && (c - 1) % uint64_t(sym_) == 0;
        if (!(tn.waiting && strobe_before && in.candidate[size_t(t)].valid)) tn.waiting = false;
        continue;
      }
      if (!tn.waiting) {
        tn.waiting = true;
        tn.wait_from = c;
        tn.wait = WaitStart();
        tn.wait.credit = arb_.settled_credit(t) - arb_.auto_pending(t);
        tn.wait.tile_ops = a0;
        tn.chosen_in_wait.assign(size_t(n), false);
      }
      if (in.sym_stb) ++tn.wait.strobes;
    }

    // CHOICE
    const ArbChoice ch = arb_.cycle(in);
    for (int t = 0; t < n; ++t) result_.least_credit = std::min(result_.least_credit, arb_.credit(t));
    if (ch.tenant >= 0) {
      if (any_choice_ && last_choice_ + 1 == c) {
        ++result_.back_to_back;
        if (last_tenant_ == ch.tenant) ++result_.stale_twice;
      }
      any_choice_ = true;
      last_choice_ = c;
      last_tenant_ = ch.tenant;
      ten_[size_t(ch.tenant)].chosen_wait_from = 0;
      for (int u = 0; u < n; ++u) {
        if (u != ch.tenant && ten_[size_t(u)].waiting) ten_[size_t(u)].chosen_in_wait[size_t(ch.tenant)] = true;
      }
      SimTenant& tn = ten_[size_t(ch.tenant)];
      if (tn.waiting) {
        WaitStart start = tn.wait;
        if (in.sym_stb) --start.strobes;
        start.chosen = tn.chosen_in_wait;
        const uint64_t bound = arb_wait_bound(sz_, quanta_, size_t(ch.tenant), start);
        const uint64_t took = c - tn.wait_from;
        tn.chosen_wait_from = tn.wait_from;
        tn.chosen_wait_bound = bound;
        ++result_.waits;
        result_.wait_margin = std::min<int64_t>(result_.wait_margin, int64_t(bound) - int64_t(took));
        if (took > bound && ++result_.wait_over_arb <= 3)
          std::printf("note: wait of tenant %d from %llu: %llu cycles, bound %llu (k0 %d, A0 %llu)\n", ch.tenant,
                      (unsigned long long)tn.wait_from, (unsigned long long)took, (unsigned long long)bound,
                      start.credit, (unsigned long long)start.tile_ops);
        tn.waiting = false;
      }
    }
    if (ch.tenant >= 0) choose(ch.tenant, ch, c);
    for (int t = 0; t < n; ++t) {
      offered_[size_t(t)] = in.candidate[size_t(t)];
        offered_slot_[size_t(t)] = ten_[size_t(t)].offer_slot;
      offered_job_[size_t(t)] = ten_[size_t(t)].offer_job;
      offered_from_[size_t(t)] = ten_[size_t(t)].offer_from;
    }

    // REGISTERED DRAIN COUNTS
    const std::vector<std::pair<int, int>> counts = drain_counts(c);
    const std::vector<int> model_counts = model_drain_counts(c);
    for (int t = 0; t < n; ++t) {
      ++result_.count_checks;
      if (model_counts[size_t(t)] != counts[size_t(t)].first && ++result_.count_differ <= 3)
        std::printf("note: drain count of tenant %d in %llu: %d, admm_drain_count %d\n", t, (unsigned long long)c,
                    counts[size_t(t)].first, model_counts[size_t(t)]);
      ten_[size_t(t)].drain_cnt = counts[size_t(t)].first;
      ten_[size_t(t)].drain_slot = counts[size_t(t)].second;
    }
  }

  for (const SimTenant& tn : ten_) {
    result_.ring_peak.push_back(tn.ring_peak);
    uint64_t latest = 0, op = 0;
    for (const SimJob& j : tn.jobs) {
      const uint64_t end = std::max(j.last_op + kResultLatency, j.last_final);
      if (j.next == j.batches.size() && j.admm_left == 0 && end > j.pushed_at) {
        latest = std::max(latest, end - j.pushed_at);
        op = std::max(op, j.last_op - j.pushed_at);
      }
    }
    result_.latest_end.push_back(latest);
    result_.latest_op.push_back(op);
  }
  return result_;
}

}  // namespace

// TESTS

static Desc sim_job(int kind, int nprb, int iter, int prb0 = 0) {
  Desc d;
  d.type = JOB_UL;
  d.kind = kind;
  d.prb0 = prb0;
  d.nprb = nprb;
  d.iter = iter;
  return d;
}

static SimTenantSpec fixed_tenant(int kind, int nprb, int iter, int rsv, int rate, int budget = 0,
                                  int bundle = BUN_4) {
  SimTenantSpec s;
  s.cfg.bundle = bundle;
  s.cfg.rsv = uint16_t(rsv);
  s.cfg.rate = rate;
  s.cfg.admm_budget = budget;
  s.job = [=](Rng&, int) { return sim_job(kind, nprb, iter); };
  return s;
}

static SimTenantSpec backlog_tenant(int kind, int rsv, int iter = 1) {
  SimTenantSpec s = fixed_tenant(kind, 48, iter, rsv, 256);
  s.backlogged = true;
  return s;
}

// A tenant with random ADMM or AUTO jobs: PRB range and K drawn per job.
static SimTenantSpec random_tenant(int rsv, int rate, bool admm_only, int bundle) {
  SimTenantSpec s;
  s.cfg.bundle = bundle;
  s.cfg.rsv = uint16_t(rsv);
  s.cfg.rate = rate;
  s.cfg.admm_budget = 3;
  s.cfg.nprb = 273;
  s.job = [=](Rng& rng, int) {
    const int kind = admm_only || rng.below(2) ? KIND_ADMM : KIND_AUTO;
    return sim_job(kind, 1 + rng.below(40), 1 + rng.below(8), rng.below(32));
  };
  return s;
}

static void report(const char* name, const Sizes& sz, const SimResult& r) {
  CHECK(r.turn_over == 0 && r.wait_over == 0, "%s at %d antennas: %llu drain turns and %llu drains over their bound",
        name, sz.ant, (unsigned long long)r.turn_over, (unsigned long long)r.wait_over);
  CHECK(r.job_end_over == 0, "%s at %d antennas: %llu job ends over their bound", name, sz.ant,
        (unsigned long long)r.job_end_over);
  CHECK(r.count_differ == 0 && r.offer_differ == 0 && r.count_checks > 0,
        "%s at %d antennas: %llu drain counts and %llu drain offers differ from admm_drain_count and drain_offer", name,
        sz.ant, (unsigned long long)r.count_differ, (unsigned long long)r.offer_differ);
  CHECK(r.hold_over == 0 && r.out_over == 0, "%s at %d antennas: %llu holds and %llu drains over the drain bound",
        name, sz.ant, (unsigned long long)r.hold_over, (unsigned long long)r.out_over);
  CHECK(r.wait_over_arb == 0 && r.waits > 0, "%s at %d antennas: %llu of %llu waits over the arbitration bound", name,
        sz.ant, (unsigned long long)r.wait_over_arb, (unsigned long long)r.waits);
  CHECK(r.interior_turns == 0, "%s at %d antennas: %llu drain turns inside a job", name, sz.ant,
        (unsigned long long)r.interior_turns);
  CHECK(r.term_over == 0, "%s at %d antennas: %llu jobs drained past their admission term", name, sz.ant,
        (unsigned long long)r.term_over);
  CHECK(r.least_credit > -cost_max(sz), "%s at %d antennas: a credit fell to %d", name, sz.ant, r.least_credit);
  CHECK(r.set_overfull == 0 && r.set_out_of_order == 0,
        "%s at %d antennas: %llu records loaded without a free tile shadow set, %llu first tile ops out of load order",
        name, sz.ant, (unsigned long long)r.set_overfull, (unsigned long long)r.set_out_of_order);
  CHECK(r.most_waiting_own <= 1 && r.most_waiting <= 2,
        "%s at %d antennas: %d batches of one tenant and %d in all waiting for their first tile op", name, sz.ant,
        r.most_waiting_own, r.most_waiting);
  std::printf("note: drain sim %s at %d antennas: %llu choices in consecutive cycles (%llu of one tenant), least "
              "credit %d\n",
              name, sz.ant, (unsigned long long)r.back_to_back, (unsigned long long)r.stale_twice, r.least_credit);
  std::printf("note: drain sim %s at %d antennas: %llu arbitration waits (least margin %lld), %llu slots, %llu turns (%llu interior, %llu slack), %llu turn checks "
              "(least margin %lld, longest %llu), %llu holds (least margin %lld), %llu job ends (least margin %lld), %llu jobs against their term (least "
              "margin %lld)\n",
              name, sz.ant, (unsigned long long)r.waits, (long long)r.wait_margin, (unsigned long long)r.slots, (unsigned long long)r.chosen_turns,
              (unsigned long long)r.interior_turns, (unsigned long long)r.slack_turns,
              (unsigned long long)r.turn_checks, (long long)(r.turn_margin == INT64_MAX ? -1 : r.turn_margin),
              (unsigned long long)r.longest_turn_wait, (unsigned long long)r.hold_checks,
              (long long)(r.hold_margin == INT64_MAX ? -1 : r.hold_margin), (unsigned long long)r.job_end_checks,
              (long long)(r.job_end_margin == INT64_MAX ? -1 : r.job_end_margin),
              (unsigned long long)r.term_checks, (long long)(r.term_margin == INT64_MAX ? -1 : r.term_margin));
}

// Ring peak of every rate-limited tenant of a mix against drain_ring_peak, beside tenants that push
// without pause.
static void ring_case(const char* name, const Sizes& sz, const std::vector<SimTenantSpec>& mix,
                      const std::vector<TenantLoad>& loads, uint64_t seed, int symbols) {
  DrainSim sim(sz, mix, seed, 11400);
  const SimResult r = sim.run(uint64_t(11400) * uint64_t(symbols));
  report(name, sz, r);
  for (size_t t = 0; t < mix.size(); ++t) {
    if (mix[t].backlogged) continue;
    const double bound = drain_ring_peak(sz, loads, t);
    CHECK(double(r.ring_peak[t]) <= bound, "%s at %d antennas: tenant %zu ring peak %lld above its bound %.1f", name,
          sz.ant, t, (long long)r.ring_peak[t], bound);
    std::printf("note: ring %s at %d antennas, tenant %zu: peak %lld, bound %.1f, latest last op %llu and job end "
                "%llu cycles after its strobe\n",
                name, sz.ant, t, (long long)r.ring_peak[t], bound, (unsigned long long)r.latest_op[t],
                (unsigned long long)r.latest_end[t]);
  }
}

static TenantLoad load_of(const SimTenantSpec& s, const Desc& d) {
  TenantLoad l;
  l.job = d;
  l.cfg = s.cfg;
  return l;
}

void test_drain_ring_simulation() {
  const Sizes sz = full_sizes();

  // ADMM K = 3 carrier beside an MMSE carrier that takes its full share.
  {
    std::vector<SimTenantSpec> mix = {fixed_tenant(KIND_ADMM, 273, 3, 5883, 100), backlog_tenant(KIND_MMSE, 3776)};
    mix[1].cfg.rate = 100;
    const std::vector<TenantLoad> loads = {load_of(mix[0], sim_job(KIND_ADMM, 273, 3)),
                                           load_of(mix[1], sim_job(KIND_MMSE, 273, 1))};
    ring_case("ADMM K = 3 beside MMSE", sz, mix, loads, 7, 10);
    mix[1] = fixed_tenant(KIND_MMSE, 273, 1, 3776, 100);
    ring_case("ADMM K = 3 beside MMSE at its rate", sz, mix, loads, 8, 10);
  }

  // 100 + 40 + 40 + 20 MHz with AUTO K = 8, budget 3 and every budget group ADMM, or ADMM K = 8 on
  // the 40 MHz tenants, the MMSE tenants pushing without pause.
  for (int kind : {KIND_AUTO, KIND_ADMM}) {
    const int rsv40 = kind == KIND_AUTO ? 1719 : 1600;
    const int nprb40 = kind == KIND_AUTO ? 106 : 40;
    std::vector<SimTenantSpec> mix = {backlog_tenant(KIND_MMSE, 3744), fixed_tenant(kind, nprb40, 8, rsv40, 40, 3),
                                      fixed_tenant(kind, nprb40, 8, rsv40, 40, 3), backlog_tenant(KIND_MMSE, 800)};
    mix[0].cfg.rate = 100;
    mix[3].cfg.rate = 20;
    mix[1].auto_admm_percent = mix[2].auto_admm_percent = 100;
    const std::vector<TenantLoad> loads = {
        load_of(mix[0], sim_job(KIND_MMSE, 273, 1)), load_of(mix[1], sim_job(kind, nprb40, 8)),
        load_of(mix[2], sim_job(kind, nprb40, 8)), load_of(mix[3], sim_job(KIND_MMSE, 51, 1))};
    ring_case(kind == KIND_AUTO ? "AUTO row" : "ADMM K = 8 row", sz, mix, loads, 9, 10);
  }
}

void test_drain_simulation() {
  for (const Sizes& sz : {full_sizes(), layout_sizes()}) {
    const bool full = sz.ant == 64;
    const int admm_rsv = full ? 5883 : 8306;

    // The requirement's pair: ADMM K = 3 on 273 PRBs beside an MMSE carrier that pushes without pause.
    {
      std::vector<SimTenantSpec> mix = {fixed_tenant(KIND_ADMM, 273, 3, admm_rsv, 100),
                                        backlog_tenant(KIND_MMSE, 3744)};
      DrainSim sim(sz, mix, 11, 11400);
      const SimResult r = sim.run(11400 * 12);
      report("ADMM K = 3 beside MMSE", sz, r);
      CHECK(r.term_checks >= 8, "ADMM pair: %llu jobs ended", (unsigned long long)r.term_checks);
    }

    // The pair with every vector of the ADMM carrier in at once, so that its batches run back to back.
    for (int k : {1, 3, 8}) {
      SimTenantSpec a = fixed_tenant(KIND_ADMM, 273, k, admm_rsv, 256);
      a.backlogged = true;
      std::vector<SimTenantSpec> mix = {a, backlog_tenant(KIND_MMSE, 3744)};
      DrainSim sim(sz, mix, 13 + uint64_t(k), 11400);
      const std::string name = "ADMM K = " + std::to_string(k) + " in one burst beside MMSE";
      report(name.c_str(), sz, sim.run(11400 * 6));
    }

    // The carrier in one burst beside ADMM tenants with short batches, whose tile ops fall between the
    // matched-filter ops of its next batch.
    for (int k : {1, 3, 8}) {
      SimTenantSpec a = fixed_tenant(KIND_ADMM, 273, 3, admm_rsv, 256);
      a.backlogged = true;
      std::vector<SimTenantSpec> mix = {a, fixed_tenant(KIND_ADMM, 1, k, 1500, 256),
                                        fixed_tenant(KIND_ADMM, 2, k, 1500, 256), backlog_tenant(KIND_MMSE, 2000)};
      mix[1].backlogged = mix[2].backlogged = true;
      DrainSim sim(sz, mix, 71 + uint64_t(k), 11400);
      const std::string name = "ADMM K = 3 in one burst beside short ADMM K = " + std::to_string(k) + " batches";
      report(name.c_str(), sz, sim.run(11400 * 6));
    }

    // The same carrier beside two tenants that keep ADMM K = 8 batches and their tile ops coming.
    for (int k : {1, 3, 8}) {
      for (bool burst : {false, true}) {
        std::vector<SimTenantSpec> mix = {fixed_tenant(KIND_ADMM, 100, k, 5000, 100),
                                          backlog_tenant(KIND_ADMM, 2000, 8), backlog_tenant(KIND_ADMM, 2000, 8),
                                          backlog_tenant(KIND_MMSE, 2400)};
        mix[0].backlogged = burst;
        DrainSim sim(sz, mix, 17 + uint64_t(k), 11400);
        const std::string name =
            "ADMM K = " + std::to_string(k) + (burst ? " in one burst" : "") + " beside ADMM K = 8 backlogs";
        report(name.c_str(), sz, sim.run(11400 * 8));
      }
    }

    // Every K and batch size of an ADMM tenant beside a backlog of MMSE and ADMM K = 8 tile ops.
    for (int k = 1; k <= 8; ++k) {
      for (int nprb : {1, 2, 3, 4, 7, 13, 44}) {
        std::vector<SimTenantSpec> mix = {fixed_tenant(KIND_ADMM, nprb, k, 2400, 60),
                                          backlog_tenant(KIND_MMSE, 3000), backlog_tenant(KIND_ADMM, 3000, 8),
                                          backlog_tenant(KIND_MMSE, 3000)};
        DrainSim sim(sz, mix, 100 + uint64_t(k * 64 + nprb), 11400);
        const SimResult r = sim.run(11400 * 6);
        const std::string name = "ADMM K = " + std::to_string(k) + ", " + std::to_string(nprb) + " PRBs in a busy mix";
        report(name.c_str(), sz, r);
      }
    }

    // A batch followed by a smaller one inside the job, in the first portion of 8- and 16-PRB bundles.
    for (int bundle : {BUN_8, BUN_16}) {
      for (int prb0 : {2, 3, 5}) {
        for (int k : {1, 3, 8}) {
          SimTenantSpec a = fixed_tenant(KIND_ADMM, 40, k, 4000, 256, 0, bundle);
          a.job = [=](Rng&, int) { return sim_job(KIND_ADMM, 40, k, prb0); };
          a.backlogged = true;
          std::vector<SimTenantSpec> mix = {a, backlog_tenant(KIND_MMSE, 3000), backlog_tenant(KIND_ADMM, 2000, 8)};
          DrainSim sim(sz, mix, 500 + uint64_t(bundle * 100 + prb0 * 10 + k), 11400);
          const std::string name = "ADMM K = " + std::to_string(k) + " from PRB " + std::to_string(prb0) + ", " +
                                   std::to_string(2 << bundle) + "-PRB bundles";
          report(name.c_str(), sz, sim.run(11400 * 3));
        }
      }
    }

    // AUTO at K = 8 with every group ADMM up to its budget, beside MMSE and ADMM backlogs.
    {
      SimTenantSpec a = fixed_tenant(KIND_AUTO, 106, 8, 2000, 40, 3);
      a.auto_admm_percent = 100;
      std::vector<SimTenantSpec> mix = {a, backlog_tenant(KIND_MMSE, 3744), backlog_tenant(KIND_ADMM, 3000, 8)};
      DrainSim sim(sz, mix, 21, 11400);
      report("AUTO K = 8 beside backlogs", sz, sim.run(11400 * 6));
    }

    // Four ADMM tenants whose jobs end together, so that their holds queue, two of them with quanta
    // far below their charges.
    for (int k : {1, 3, 8}) {
      std::vector<SimTenantSpec> mix;
      const int rsv[4] = {64, 100, 3000, 8000};
      for (int t = 0; t < 4; ++t) mix.push_back(fixed_tenant(KIND_ADMM, 1 + 4 * t, k, rsv[t], 256));
      mix[3].backlogged = true;
      DrainSim sim(sz, mix, 40 + uint64_t(k), 2000);
      const std::string name = "four ADMM tenants at K = " + std::to_string(k);
      report(name.c_str(), sz, sim.run(2000 * 40));
    }

    // Random ADMM and AUTO jobs on every bundle size, with late vectors, bursts and small quanta.
    for (uint64_t seed = 0; seed < 16; ++seed) {
      Rng draw(900 + seed);
      std::vector<SimTenantSpec> mix;
      for (int t = 0; t < 3; ++t) {
        SimTenantSpec a = random_tenant(64 + draw.below(3000), 20 + draw.below(200), t == 2, draw.below(4));
        a.late = draw.below(3) == 0;
        a.backlogged = draw.below(3) == 0;
        a.auto_admm_percent = 30 + draw.below(71);
        mix.push_back(a);
      }
      mix.push_back(backlog_tenant(KIND_MMSE, 64 + draw.below(3000)));
      DrainSim sim(sz, mix, 300 + seed, 11400);
      const std::string name = "random " + std::to_string(seed);
      report(name.c_str(), sz, sim.run(11400 * 4));
    }
  }
}

// TILE SHADOW SETS

// First ops of the ADMM batches of a run from cycle from on: spacing of consecutive first ops of any
// tenant, and the first ops that follow one of the other tenant.
struct FirstOpSpacing {
  uint64_t batches = 0, alternations = 0;
  uint64_t longest = 0;
  double mean = 0.0;
};

static FirstOpSpacing first_op_spacing(const SimResult& r, uint64_t from) {
  FirstOpSpacing f;
  uint64_t first = 0, last = 0;
  int last_tenant = -1;
  for (const std::pair<uint64_t, int>& op : r.first_ops) {
    if (op.first < from) continue;
    if (f.batches == 0) first = op.first;
    else {
      f.longest = std::max(f.longest, op.first - last);
      if (op.second != last_tenant) ++f.alternations;
    }
    last = op.first;
    last_tenant = op.second;
    ++f.batches;
  }
  if (f.batches > 1) f.mean = double(last - first) / double(f.batches - 1);
  return f;
}

// Two ADMM K = 2 tenants with 48-vector batches and every vector in: with two tile shadow sets each
// tenant's record loads while the other's batch waits for its first tile op, so the tenants alternate
// and first ops follow each other by the batch charge. One tenant alone waits for its own older
// batch's first tile op and is spaced by more. One set makes the pair wait as the tenant alone does,
// and the same check must then fail.
void test_tile_shadow_sets() {
  for (const Sizes& sz : {full_sizes(), layout_sizes()}) {
    const int charge = int(batch_cost(sz, KIND_ADMM, 48, 2));
    const uint64_t cycles = 11400 * 2, from = 2000;
    auto run = [&](int sets, int tenants, SimResult& r) {
      std::vector<SimTenantSpec> mix;
      for (int t = 0; t < tenants; ++t) {
        mix.push_back(backlog_tenant(KIND_ADMM, 5000, 2));
        mix.back().job = [](Rng&, int) { return sim_job(KIND_ADMM, 272, 2); };
      }
      DrainSim sim(sz, mix, 60 + uint64_t(sets * 2 + tenants), 11400, sets);
      r = sim.run(cycles);
      const FirstOpSpacing f = first_op_spacing(r, from);
      std::printf("note: %d tile shadow sets, %d ADMM K = 2 tenants at %d antennas: %llu batches, %llu alternations, "
                  "first ops %.2f cycles apart on average and %llu at most, charge %d\n",
                  sets, tenants, sz.ant, (unsigned long long)f.batches, (unsigned long long)f.alternations, f.mean,
                  (unsigned long long)f.longest, charge);
      return f;
    };
    auto at_charge = [&](const FirstOpSpacing& f) {
      return f.batches > 100 && f.alternations + 1 == f.batches && f.longest <= uint64_t(charge);
    };

    SimResult pair, alone, single;
    const FirstOpSpacing two = run(2, 2, pair);
    report("two ADMM K = 2 tenants", sz, pair);
    CHECK(at_charge(two), "two sets at %d antennas: %llu of %llu first ops alternate, longest spacing %llu against the "
          "charge %d", sz.ant, (unsigned long long)two.alternations, (unsigned long long)two.batches,
          (unsigned long long)two.longest, charge);
    CHECK(pair.most_waiting == 2 && pair.most_waiting_own == 1,
          "two sets at %d antennas: %d batches waiting for a first tile op at once, %d of one tenant", sz.ant,
          pair.most_waiting, pair.most_waiting_own);

    const FirstOpSpacing own = run(2, 1, alone);
    report("one ADMM K = 2 tenant", sz, alone);
    CHECK(own.batches > 100 && own.mean > charge && alone.most_waiting == 1,
          "one tenant at %d antennas: first ops %.2f apart against the charge %d, %d waiting", sz.ant, own.mean, charge,
          alone.most_waiting);

    const FirstOpSpacing one = run(1, 2, single);
    CHECK(!at_charge(one) && one.mean > charge && single.most_waiting == 1,
          "one set at %d antennas: first ops %.2f apart against the charge %d, %d waiting", sz.ant, one.mean, charge,
          single.most_waiting);
  }
}

// LONE ADMM OR AUTO TENANT
//
// A tenant whose ADMM batches do not alternate with another tenant's is spaced by its own waits:
// its next batch waits for the first tile op of its previous batch and for the slot of the batch
// two before, and a batch of an AUTO bank for both of its slots to be idle. The charge counts none
// of these. For every kind, bundle, K and group count that a bank holds (AUTO with every group
// ADMM), one job is pushed at a strobe with its vectors at the highest rate (255 / 256 per cycle),
// and its last result is taken from the simulation. With the deadline one cycle before the next
// strobe, a job that costs c and ends e cycles after its strobe misses it at every SYM_CYCLES from c
// to e, so the smallest SYM_CYCLES from which on admission keeps every such job inside its interval
// is one above the latest e with e >= c. The rated symbol is checked alone, and beside an MMSE
// carrier of 273 PRBs with the largest job of each kind, bundle and K whose cost and two banks fit
// beside it, the two jobs pushed at the same strobe and no later jobs.
namespace {

struct LoneRun {
  int kind = 0, bundle = 0, iter = 0, groups = 0, batches = 0;
  uint32_t cost = 0;
  uint64_t end = 0;
};

const char* lone_name(const LoneRun& r) {
  static const char* bundles[4] = {"2-PRB", "4-PRB", "8-PRB", "16-PRB"};
  static char text[96];
  std::snprintf(text, sizeof text, "%s %s groups K %d, %d groups", r.kind == KIND_ADMM ? "ADMM" : "AUTO",
                bundles[r.bundle], r.iter, r.groups);
  return text;
}

SimTenantSpec lone_spec(int kind, int bundle, int iter, int groups, Desc* d) {
  const int nprb = std::min(groups * (2 << bundle), 273);
  SimTenantSpec s = fixed_tenant(kind, nprb, iter, 0, 255, kind == KIND_AUTO ? groups : 0, bundle);
  s.auto_admm_percent = 100;
  *d = sim_job(kind, nprb, iter);
  return s;
}

}  // namespace

void lone_admm_table() {
  constexpr int kRated = 11400;
  for (const Sizes& sz : {full_sizes(), layout_sizes()}) {
    std::vector<LoneRun> runs;
    for (int kind : {KIND_ADMM, KIND_AUTO}) {
      for (int bundle = BUN_2; bundle <= BUN_16; ++bundle) {
        for (int k = 1; k <= 8; ++k) {
          for (int g = 1; (g - 1) * (2 << bundle) < 273; ++g) {
            Desc d;
            SimTenantSpec s = lone_spec(kind, bundle, k, g, &d);
            if (bank_words(sz, d, s.cfg) > sz.cmem_depth() / 2) break;
            LoneRun r;
            r.kind = kind;
            r.bundle = bundle;
            r.iter = k;
            r.groups = g;
            r.cost = job_cost(sz, d, s.cfg);
            r.batches = int(job_batch_list(d, s.cfg).size());
            s.cfg.rsv = uint16_t(std::min<uint32_t>(r.cost, 65535));
            DrainSim sim(sz, {s}, 1000 + uint64_t(g), 65535);
            const SimResult res = sim.run(60000);
            CHECK(res.term_checks == 1 && res.latest_end[0] > 0, "lone %s at %d antennas ended %llu times", lone_name(r),
                  sz.ant, (unsigned long long)res.term_checks);
            r.end = res.latest_end[0];
            runs.push_back(r);
          }
          const LoneRun& last = runs.back();
          std::printf("lone at %d antennas, %s: cost %u, last result %llu cycles after its strobe, %.1f cycles a "
                      "batch against %.1f charged\n",
                      sz.ant, lone_name(last), last.cost, (unsigned long long)last.end,
                      double(last.end) / last.batches, double(last.cost) / last.batches);
        }
      }
    }
    for (int kind : {KIND_ADMM, KIND_AUTO}) {
      const LoneRun* worst = nullptr;
      const LoneRun* rated = nullptr;
      int past = 0, of = 0;
      for (const LoneRun& r : runs) {
        if (r.kind != kind) continue;
        if (r.end >= r.cost && (worst == nullptr || r.end > worst->end)) worst = &r;
        if (r.cost > uint32_t(kRated)) continue;
        ++of;
        if (r.end >= uint64_t(kRated)) {
          ++past;
          if (rated == nullptr || r.end > rated->end) rated = &r;
        }
      }
      std::printf("SYM_CYCLES for a lone %s tenant at %d antennas: at least %llu (%s: cost %u, last result %llu)\n",
                  kind == KIND_ADMM ? "ADMM" : "AUTO", sz.ant, (unsigned long long)(worst ? worst->end + 1 : 0),
                  worst ? lone_name(*worst) : "none", worst ? worst->cost : 0u,
                  (unsigned long long)(worst ? worst->end : 0));
      std::printf("SYM_CYCLES %d, lone %s tenant at %d antennas: %d of %d admitted jobs end past the interval%s%s\n",
                  kRated, kind == KIND_ADMM ? "ADMM" : "AUTO", sz.ant, past, of, rated ? ", latest " : "",
                  rated ? lone_name(*rated) : "");
      if (rated) std::printf("  (cost %u, last result %llu)\n", rated->cost, (unsigned long long)rated->end);
    }

    // The rated symbol beside an MMSE carrier of 273 PRBs, one job of each tenant per symbol.
    const Desc mmse = sim_job(KIND_MMSE, 273, 1);
    const int room = kRated - int(job_cost(sz, mmse, TenantCfg()));
    const int cmem_room = (sz.cmem_depth() - 2 * bank_words(sz, mmse, TenantCfg())) / 2;
    if (cmem_room <= 0) {
      std::printf("SYM_CYCLES %d at %d antennas: an MMSE carrier of 273 PRBs leaves no cmem for a second carrier\n",
                  kRated, sz.ant);
      continue;
    }
    int past = 0, cases = 0;
    for (int kind : {KIND_ADMM, KIND_AUTO}) {
      for (int bundle = BUN_2; bundle <= BUN_16; ++bundle) {
        for (int k = 1; k <= 8; ++k) {
          // The largest job that fits the rest of the interval and, with two banks, the rest of cmem.
          const LoneRun* big = nullptr;
          for (const LoneRun& r : runs) {
            if (r.kind != kind || r.bundle != bundle || r.iter != k || r.cost > uint32_t(room)) continue;
            Desc d;
            const SimTenantSpec s = lone_spec(kind, bundle, k, r.groups, &d);
            if (bank_words(sz, d, s.cfg) <= cmem_room) big = &r;
          }
          if (big == nullptr) continue;
          Desc d;
          SimTenantSpec s = lone_spec(kind, bundle, k, big->groups, &d);
          s.cfg.rsv = uint16_t(big->cost);
          SimTenantSpec m = fixed_tenant(KIND_MMSE, 273, 1, kRated - int(big->cost), 255);
          DrainSim sim(sz, {s, m}, 2000 + uint64_t(kind * 64 + bundle * 8 + k), 65535);
          const SimResult res = sim.run(60000);
          ++cases;
          const bool over = res.latest_end[0] >= uint64_t(kRated) || res.latest_end[1] >= uint64_t(kRated);
          past += over;
          std::printf("SYM_CYCLES %d at %d antennas, %s beside MMSE (RSV %u and %d): last results %llu and %llu "
                      "cycles after their strobe%s\n",
                      kRated, sz.ant, lone_name(*big), big->cost, kRated - int(big->cost), (unsigned long long)res.latest_end[0],
                      (unsigned long long)res.latest_end[1], over ? ", past the interval" : "");
        }
      }
    }
    std::printf("SYM_CYCLES %d at %d antennas beside an MMSE carrier: %d of %d cases end past the interval\n", kRated,
                sz.ant, past, cases);
  }
}
