// mtr_admm between an emulated scheduler and array: every modulation and K = 1 to 8, batches of
// 12 to 48 vectors filling while others iterate, random demapper back-pressure and soft resets.
// DL headers of kind ADMM for slots in use come between, and must not change their beta.
// The emulated array computes the tile ops and the final vectors are compared with the
// reference model.

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmtr_admm.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = 4;
constexpr int kTiles = kAnt / kLay;
constexpr int kSlots = kTen * 2;
constexpr int kLvecW = kLay * 32;
constexpr int kTvecW = kTiles * kLvecW;
constexpr int kCmemW = 64 * kLay;
constexpr int kFullLatency = 9;   // full op issue to ap_dm_valid
constexpr int kOwnDelay = kFullLatency - 1;  // owner tag to the ap_dm_busy_next of its slot
constexpr int kTileToDrain = 11;  // last tile op of a batch to its slot draining
constexpr int kTileLatency = 7;   // tile op to ap_adm_valid
constexpr int kTileRoundTrip = 12;
constexpr int kHeaderToStart = 8;
constexpr int kOpmModLsb = 6;
constexpr int kOpmLayLsb = 8;
constexpr int kOpmFirst = 13;
constexpr int kOpmLastB = 14;
constexpr int kOpmLastJ = 15;
constexpr int kOpmPathLsb = 16;
constexpr int kOpmAslot = 18;
constexpr int kPathMmse = 0;
constexpr int kPathAdmm = 1;
constexpr int kCountW = 6;        // BATCH_W
constexpr uint64_t kWatchdog = 400000;

// Owner of an idle array slot
enum OwnPolicy { OWN_NONE, OWN_LAST, OWN_LIST };

struct Traffic {
  int mmse_percent = 20;         // share of free array cycles given to MMSE ops
  OwnPolicy own = OWN_LAST;      // OWN_NONE tags no slot at all
  std::vector<int> own_list;     // owners of idle slots in turn, for OWN_LIST
  int hold_percent = 0;          // chance per idle cycle of a drain hold for a tenant with a count
  uint64_t reset_after = 0;      // soft reset of reset_tenant from then on, 0 for none
  int reset_tenant = 0;
  bool reset_draining = false;   // reset in the middle of a drain instead of while a batch fills
  int tile_sets = 1;             // tile shadow sets of the emulated array
};

// Cases the model saw, so that a scenario can require its own
struct DrainStats {
  uint64_t owner_ahead = 0;      // owner's slot sent ahead of an older slot of another tenant
  uint64_t fallback = 0;         // owned cycle without a draining slot of its owner
  uint64_t two_draining = 0;     // vector sent while its tenant had a second draining slot
  uint64_t second_older = 0;     // the same, sent from slot 1 ahead of slot 0
  uint64_t reset_mid_drain = 0;
  uint64_t holds = 0;            // holds whose slot drained in time
  uint64_t counts = 0;           // nonzero counts compared
  uint64_t coming_ops = 0;       // counts lowered by tile ops still to issue in the other slot
  uint64_t two_waiting = 0;      // cycles with batches of two tenants waiting for their first tile op
  uint64_t own_wait = 0;         // cycles in which only its tenant's waiting batch holds a prefetch
};

template <typename W>
void put_bits(W& wide, const mtr::Bits& b) {
  for (int i = 0; i < (b.width + 31) / 32; ++i) {
    const int w = std::min(32, b.width - 32 * i);
    wide[i] = static_cast<uint32_t>(b.get(32 * i, w));
  }
}

template <typename W>
mtr::Bits get_bits(const W& wide, int width) {
  mtr::Bits b(width);
  for (int i = 0; i < width; i += 32) b.set(i, std::min(32, width - i), wide[i / 32]);
  return b;
}

mtr::Sizes sizes() { return mtr::Sizes{kAnt, kLay, kTen}; }

struct Batch {
  int id = 0;
  int tenant = 0;
  int aslot = -1;  // chosen at the prefetch
  int jid = 0;
  int mod = 0;
  int layers = kLay;
  int iter = 1;
  int nvec = 48;
  bool last_job = false;
  mtr::TileSet set;
  uint32_t beta = 0;
  std::vector<mtr::CVec> mf;  // matched filter outputs, the u scale
  std::vector<mtr::CVec> expect;
  bool cancelled = false;
  int64_t cancel_at = -1;        // cycle of the soft reset pulse
  int received = 0;
  int mf_sent = 0;
  int ops_total = 0;             // tile ops, K ceil(nvec / TILES)
  int ops_issued = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmtr_admm>(ctx_.get());
  }

  int failures = 0;
  uint64_t vectors = 0;
  uint64_t compared = 0;
  uint64_t tile_ops = 0;
  uint64_t dl_hits = 0;  // DL headers of kind ADMM naming a reserved or busy slot
  int gapless = 0;

  void fail(const std::string& what) {
    if (failures < 20) std::printf("FAIL %s (cycle %" PRIu64 ")\n", what.c_str(), cycle_);
    ++failures;
  }

  std::mt19937_64& rng() { return rng_; }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    clear_inputs();
    top_->eval();
    for (int i = 0; i < 4; ++i) edge();
    top_->rst_n = 1;
    top_->eval();
    edge();
  }

  Batch make_batch(int mod, int iter, int nvec, int tenant = -1) {
    Batch b;
    b.id = next_id_++;
    b.tenant = static_cast<int>(rng_() % kTen);
    if (tenant >= 0) b.tenant = tenant;
    b.jid = static_cast<int>(rng_() % 16);
    b.mod = mod;
    b.iter = iter;
    b.nvec = nvec;
    b.ops_total = iter * ((nvec + kTiles - 1) / kTiles);
    b.layers = (rng_() % 3 == 0) ? 1 + static_cast<int>(rng_() % kLay) : kLay;
    b.last_job = rng_() % 2 == 0;
    b.beta = static_cast<uint32_t>(rng_() % (1u << 23));
    if (rng_() % 8 == 0) b.beta = 0;

    // Hermitian A^-1 with a positive diagonal, the lower part mirrored as the filter writes it
    b.set.a.assign(static_cast<size_t>(kLay) * kLay, mtr::CInt{});
    for (int i = 0; i < b.layers; ++i) {
      for (int j = i; j < b.layers; ++j) {
        mtr::CInt v;
        if (i == j) {
          v.re = 1024 + static_cast<int64_t>(rng_() % 1024);
        } else {
          v.re = static_cast<int64_t>(rng_() % 2048) - 1024;
          v.im = static_cast<int64_t>(rng_() % 4096) - 2048;
        }
        b.set.a[i * kLay + j] = v;
        b.set.a[j * kLay + i] = {v.re, std::min<int64_t>(-v.im, 2047)};
      }
    }
    const int pick = static_cast<int>(rng_() % 10);
    b.set.tshift = pick == 0 ? 0 : pick == 1 ? 40 + static_cast<int>(rng_() % 24) : 11 + static_cast<int>(rng_() % 4);

    for (int v = 0; v < nvec; ++v) {
      mtr::CVec m(kLay);
      for (int k = 0; k < b.layers; ++k) {
        const int64_t range = (rng_() % 6 == 0) ? 65536 : 8192;
        m[k].re = static_cast<int64_t>(rng_() % range) - range / 2;
        m[k].im = static_cast<int64_t>(rng_() % range) - range / 2;
      }
      b.mf.push_back(m);
    }

    for (const auto& m : b.mf) {
      b.expect.push_back(mtr::admm_iterate(sizes(), b.set, m, b.beta, b.mod, b.iter).out);
    }
    return b;
  }

  // Runs the batches to the end under the given traffic.
  void run(std::vector<Batch> batches, const Traffic& traffic) {
    batches_ = std::move(batches);
    size_t next_pf = 0;
    int pf_batch = -1;        // prefetched, not started
    uint64_t pf_cycle = 0;
    std::deque<int> filling;  // started, MF ops still to issue
    bool tile_next = false;
    std::deque<mtr::TileSet> loaded;  // tile shadow sets in load order
    int waiting[kTen] = {};           // started batches without their first tile op, per tenant
    bool reserved[kSlots] = {};
    const uint64_t start_cycle = cycle_;
    bool reset_done = traffic.reset_after == 0;
    size_t list_pos = 0;

    while (true) {
      if (cycle_ - start_cycle > kWatchdog) {
        fail("watchdog");
        break;
      }
      bool all_done = next_pf == batches_.size() && pf_batch < 0 && filling.empty() && !hold_.active;
      for (const auto& b : batches_) {
        if (!b.cancelled && b.received < b.nvec) all_done = false;
      }
      if (all_done && top_->adm_sch_slot_busy == 0 && tile_results_.empty()) break;

      clear_inputs();
      bool cancel_now = false;

      // SOFT RESET
      // The reset waits for a filling batch of the tenant, which has not issued its first tile op,
      // or for a slot of the tenant that has sent some of its final vectors and not all.
      bool tenant_ready = false;
      if (traffic.reset_draining) {
        for (int a = 0; a < 2; ++a) {
          const int s = traffic.reset_tenant * 2 + a;
          if (dslots_[s].left > 0 && dslots_[s].left < batches_[slot_batch_[s]].nvec) tenant_ready = true;
        }
      } else {
        for (int i : filling) tenant_ready |= batches_[i].tenant == traffic.reset_tenant;
      }
      if (!reset_done && cycle_ - start_cycle >= traffic.reset_after && tenant_ready) {
        reset_done = true;
        cancel_now = true;
        if (traffic.reset_draining) ++stats.reset_mid_drain;
        soft_reset(traffic.reset_tenant);
        for (int s = 0; s < 2; ++s) reserved[traffic.reset_tenant * 2 + s] = false;
        filling.erase(std::remove_if(filling.begin(), filling.end(),
                                     [&](int i) { return batches_[i].tenant == traffic.reset_tenant; }),
                      filling.end());
        if (pf_batch >= 0 && batches_[pf_batch].tenant == traffic.reset_tenant) {
          // the scheduler drops a prefetched record of a reset tenant
          batches_[pf_batch].cancelled = true;
          loaded.pop_back();
          pf_batch = -1;
        }
        if (hold_.active && hold_.tenant == traffic.reset_tenant) hold_.active = false;
      }
      if (rst_cycles_ > 0) {
        top_->csr_ten_in_rst = 1u << rst_tenant_;
        if (rst_cycles_ == 16) top_->csr_ten_rst = 1u << rst_tenant_;
        --rst_cycles_;
      }

      // ARRAY RESULTS
      auto full = full_results_.find(cycle_);
      if (full != full_results_.end()) {
        top_->ap_dm_valid = 1;
        top_->ap_dm_meta = full->second.meta;
        put_bits(top_->ap_dm_x, full->second.x);
      }
      const bool busy_next = full_results_.count(cycle_ + 1) && full_results_[cycle_ + 1].mmse;
      top_->ap_dm_busy_next = busy_next;
      auto tile = tile_results_.find(cycle_);
      if (tile != tile_results_.end()) {
        top_->ap_adm_valid = 1;
        top_->ap_adm_tag = tile->second.tag;
        put_bits(top_->ap_adm_x, tile->second.x);
        tile_results_.erase(tile);
      }

      // PREFETCH: one record at a time, into a free tile shadow set and an idle slot, and not while a
      // batch of its tenant waits for its first tile op
      const bool set_free = static_cast<int>(loaded.size()) < traffic.tile_sets;
      const bool own_wait = next_pf < batches_.size() && waiting[batches_[next_pf].tenant] > 0;
      if (pf_batch < 0 && set_free && own_wait && rst_cycles_ == 0) ++stats.own_wait;
      if (pf_batch < 0 && set_free && !own_wait && next_pf < batches_.size() && rst_cycles_ == 0) {
        Batch& b = batches_[next_pf];
        int slot = -1;
        for (int s = 0; s < 2 && slot < 0; ++s) {
          const int id = b.tenant * 2 + s;
          if (!reserved[id] && !((top_->adm_sch_slot_busy >> id) & 1)) slot = s;
        }
        if (slot >= 0) {
          b.aslot = slot;
          reserved[b.tenant * 2 + slot] = true;
          mtr::Header h;
          h.kind = mtr::KIND_ADMM;
          h.layers = b.layers;
          h.mu.assign(kLay, 0);
          h.v.assign(kLay, 0);
          h.beta = b.beta;
          h.tshift = b.set.tshift;
          const mtr::Bits word = mtr::header_pack(sizes(), h);
          top_->ap_dm_hdr_valid = 1;
          top_->ap_dm_hdr_tenant = b.tenant;
          top_->ap_dm_hdr_aslot = slot;
          top_->ap_dm_hdr_ul = 1;
          put_bits(top_->ap_dm_hdr, word);
          loaded.push_back(b.set);
          pf_batch = static_cast<int>(next_pf++);
          pf_cycle = cycle_;
        }
      } else if (rng_() % 8 == 0) {
        // DL header with a random beta
        mtr::Header h;
        h.kind = mtr::KIND_ADMM;
        h.layers = kLay;
        h.mu.assign(kLay, 0);
        h.v.assign(kLay, 0);
        h.beta = static_cast<uint32_t>(rng_() % (1u << 23));
        const int id = static_cast<int>(rng_() % kSlots);
        top_->ap_dm_hdr_valid = 1;
        top_->ap_dm_hdr_tenant = id / 2;
        top_->ap_dm_hdr_aslot = id % 2;
        top_->ap_dm_hdr_ul = 0;
        put_bits(top_->ap_dm_hdr, mtr::header_pack(sizes(), h));
        if (reserved[id] || ((top_->adm_sch_slot_busy >> id) & 1)) ++dl_hits;
      } else {
        mtr::Bits junk(kCmemW);
        for (int i = 0; i < kCmemW; i += 32) junk.set(i, 32, static_cast<uint32_t>(rng_()));
        put_bits(top_->ap_dm_hdr, junk);
        top_->ap_dm_hdr_ul = rng_() % 2;
      }

      // FULL OP, HOLD OR IDLE SLOT IN THIS CYCLE, unless mtr_admm claimed it
      // At most one batch fills at a time, because the next prefetch waits for its first tile op.
      // A hold starts only between batches and keeps every op off the array for its slots.
      int slot_owner = -1;
      if (!tile_next) {
        if (!hold_.active && filling.empty() && rst_cycles_ == 0 &&
            static_cast<int>(rng_() % 100) < traffic.hold_percent) {
          start_hold();
        }
        int issue = -1;
        bool start = false;
        if (hold_.active) {
          slot_owner = hold_.tenant;
          last_owner_ = hold_.tenant;
          if (--hold_.left == 0) {
            hold_.active = false;
            held_[hold_.batch] = cycle_;
            if (hold_.timed) hold_checks_.push_back({hold_.batch, cycle_ + kFullLatency});
          }
        } else if (!filling.empty()) {
          if (rng_() % 8 != 0) issue = filling.front();
        } else if (pf_batch >= 0 && cycle_ >= pf_cycle + kHeaderToStart && rst_cycles_ == 0) {
          issue = pf_batch;
          start = true;
        }
        if (start) {
          Batch& b = batches_[issue];
          top_->sch_adm_start_valid = 1;
          top_->sch_adm_start_tenant = b.tenant;
          top_->sch_adm_start_aslot = b.aslot;
          top_->sch_adm_start_iter = b.iter;
          top_->sch_adm_start_nvec = b.nvec;
          top_->sch_adm_start_meta = batch_meta(b);
          filling.push_back(issue);
          start_order_.push_back(issue);
          iter_order_.push_back(issue);
          slot_batch_[b.tenant * 2 + b.aslot] = issue;
          dslots_[b.tenant * 2 + b.aslot].tile_ops = b.ops_total;
          reserved[b.tenant * 2 + b.aslot] = false;  // adm_sch_slot_busy covers it from now
          pf_batch = -1;
        }
        if (issue >= 0) {
          Batch& b = batches_[issue];
          FullResult r;
          r.meta = batch_meta(b) | (b.mf_sent == 0 ? 1 << kOpmFirst : 0) |
                   (b.mf_sent + 1 == b.nvec ? 1 << kOpmLastB : 0);
          r.x = mtr::pack_cvec16(b.mf[b.mf_sent]);
          full_results_[cycle_ + kFullLatency] = r;
          if (++b.mf_sent == b.nvec) filling.pop_front();
          last_owner_ = b.tenant;
          if (traffic.own != OWN_NONE) slot_owner = b.tenant;
        } else if (!hold_.active && slot_owner < 0 && static_cast<int>(rng_() % 100) < traffic.mmse_percent) {
          FullResult r;
          r.mmse = true;
          r.meta = static_cast<int>(rng_() & 0xFFFF) | (kPathMmse << kOpmPathLsb);
          r.x = mtr::Bits(kLvecW);
          full_results_[cycle_ + kFullLatency] = r;
        } else if (slot_owner < 0) {
          if (traffic.own == OWN_LAST) slot_owner = last_owner_;
          if (traffic.own == OWN_LIST) slot_owner = traffic.own_list[list_pos++ % traffic.own_list.size()];
        }
        if (slot_owner >= 0) {
          top_->sch_adm_own_valid = 1;
          top_->sch_adm_own_tenant = slot_owner;
        }
      }

      top_->eval();

      // OUTPUTS OF THIS CYCLE
      if (top_->adm_ap_tile_valid) {
        if (!tile_next) fail("tile op without a claim");
        slot_owner = tile_owner();
        PendingTile p;
        p.cycle = cycle_;
        p.tag = top_->adm_ap_tile_tag;
        if (top_->adm_ap_tile_first) {
          if (loaded.empty()) {
            fail("first tile op without a loaded tile set");
          } else {
            tile_active_ = loaded.front();
            loaded.pop_front();
          }
          if (slot_owner >= 0 && waiting[slot_owner] > 0) {
            --waiting[slot_owner];
          } else {
            fail("first tile op of a tenant without a waiting batch");
          }
          ++first_ops_;
        }
        p.set = tile_active_;
        pending_tiles_.push_back(p);
        ++tile_ops;
      }
      owner_of_slot_[cycle_] = slot_owner;

      // The wait level shows the batches started before this cycle that have not had their first
      // tile op by it.
      int tenants_waiting = 0;
      for (int t = 0; t < kTen; ++t) {
        const bool level = (top_->adm_sch_tile_wait >> t) & 1u;
        if (level != (waiting[t] > 0)) {
          fail("tenant " + std::to_string(t) + " tile wait " + std::to_string(level) + ", expected " +
               std::to_string(waiting[t] > 0));
        }
        tenants_waiting += waiting[t] > 0;
      }
      if (tenants_waiting == 2) ++stats.two_waiting;
      if (top_->sch_adm_start_valid) ++waiting[top_->sch_adm_start_tenant];
      if (!pending_tiles_.empty() && pending_tiles_.front().cycle + 2 == cycle_) {
        const PendingTile p = pending_tiles_.front();
        pending_tiles_.pop_front();
        const mtr::Bits u = get_bits(top_->adm_ap_u, kTvecW);
        mtr::Bits x(kTvecW);
        for (int t = 0; t < kTiles; ++t) {
          mtr::Bits lane(kLvecW);
          for (int i = 0; i < kLvecW; i += 32) lane.set(i, 32, u.get(t * kLvecW + i, 32));
          const mtr::CVec xt = mtr::tile_apply(sizes(), p.set, mtr::unpack_cvec16(lane, kLay));
          const mtr::Bits packed = mtr::pack_cvec16(xt);
          for (int i = 0; i < kLvecW; i += 32) x.set(t * kLvecW + i, 32, packed.get(i, 32));
        }
        TileResult r;
        r.tag = p.tag;
        r.x = x;
        tile_results_[p.cycle + kTileLatency] = r;
      }
      check_output();
      check_holds();
      check_counts();
      if (cancel_now) {
        // from the cycle after the pulse no final vector of the tenant may leave
        for (auto& b : batches_) {
          if (b.tenant == traffic.reset_tenant && b.aslot >= 0 && b.received < b.nvec && !b.cancelled) {
            b.cancelled = true;
            b.cancel_at = static_cast<int64_t>(cycle_);
          }
        }
      }
      model_drain(busy_next);
      if (top_->adm_ap_tile_valid) tile_cycles_.push_back(cycle_);
      if (top_->adm_ap_tile_valid && top_->adm_ap_tile_first) first_cycles_.push_back(cycle_);
      tile_next = top_->adm_sch_tile_next;

      full_results_.erase(cycle_);
      edge();
    }
    for (const auto& b : batches_) {
      if (!b.cancelled && b.received != b.nvec) fail("batch " + std::to_string(b.id) + " incomplete");
    }
    for (int s = 0; s < kSlots; ++s) {
      if (dslots_[s].left > 0) fail("slot " + std::to_string(s) + " still draining in the model");
    }
    if (!hold_checks_.empty()) fail("a drain hold was not checked");
    if (!reset_done) fail("the soft reset found no batch of its tenant in the state it waits for");

    // Every started batch swaps its tile set in exactly once, a cancelled one too.
    if (first_cycles_.size() != start_order_.size()) {
      fail("first tile ops " + std::to_string(first_cycles_.size()) + " for " +
           std::to_string(start_order_.size()) + " started batches");
    }

    // A batch of 48 vectors issues its tile ops in consecutive cycles.
    for (size_t n = 0; n < first_cycles_.size() && n < start_order_.size(); ++n) {
      const Batch& b = batches_[start_order_[n]];
      if (b.cancelled || b.nvec != 48) continue;
      const uint64_t ops = static_cast<uint64_t>(b.iter) * (48 / kTiles);
      auto at = std::lower_bound(tile_cycles_.begin(), tile_cycles_.end(), first_cycles_[n]);
      for (uint64_t i = 0; i < ops; ++i, ++at) {
        if (at == tile_cycles_.end() || *at != first_cycles_[n] + i) {
          fail("batch " + std::to_string(b.id) + " has a gap in its tile ops");
          break;
        }
      }
      ++gapless;
    }
    tile_cycles_.clear();
    first_cycles_.clear();
    start_order_.clear();
    iter_order_.clear();
    held_.clear();
  }

  DrainStats stats;

 private:
  struct FullResult {
    bool mmse = false;
    int meta = 0;
    mtr::Bits x;
  };
  struct TileResult {
    int tag = 0;
    mtr::Bits x;
  };
  struct PendingTile {
    uint64_t cycle = 0;
    int tag = 0;
    mtr::TileSet set;
  };
  struct Hold {
    bool active = false;
    int tenant = 0;
    int left = 0;                // array slots still to tag
    int batch = 0;               // batch in the slot shown with the count
    bool timed = false;          // the other slot had no tile op left to issue
  };

  static int batch_meta(const Batch& b) {
    return b.tenant | (b.jid << 2) | (b.mod << kOpmModLsb) | (b.layers << kOpmLayLsb) |
           (b.last_job ? 1 << kOpmLastJ : 0) | (kPathAdmm << kOpmPathLsb) | (b.aslot << kOpmAslot);
  }

  void soft_reset(int tenant) {
    rst_tenant_ = tenant;
    rst_cycles_ = 16;
  }

  void clear_inputs() {
    top_->sch_adm_start_valid = 0;
    top_->ap_adm_valid = 0;
    top_->ap_dm_valid = 0;
    top_->ap_dm_busy_next = 0;
    top_->ap_dm_hdr_valid = 0;
    top_->csr_ten_rst = 0;
    top_->csr_ten_in_rst = 0;
    top_->sch_adm_own_valid = 0;
    top_->sch_adm_own_tenant = 0;
  }

  // The tile op of this cycle belongs to the oldest started batch that still has tile ops: every
  // op of a live batch, the ops up to the cycle after the pulse of a batch reset after its first
  // op, and one op of a batch reset before its first.
  int tile_owner() {
    const int64_t now = static_cast<int64_t>(cycle_);
    while (!iter_order_.empty()) {
      const Batch& f = batches_[iter_order_.front()];
      if (f.cancel_at < 0 || f.ops_issued == 0 || now <= f.cancel_at + 1) break;
      iter_order_.pop_front();
    }
    if (iter_order_.empty()) {
      fail("tile op of no started batch");
      return -1;
    }
    const int index = iter_order_.front();
    Batch& f = batches_[index];
    const bool first = f.ops_issued == 0;
    const bool dummy = first && f.cancel_at >= 0 && now > f.cancel_at + 1;
    if (static_cast<bool>(top_->adm_ap_tile_first) != first) {
      fail("tile op " + std::to_string(f.ops_issued) + " of batch " + std::to_string(f.id) +
           " with the first flag " + std::to_string(top_->adm_ap_tile_first));
    }
    ++f.ops_issued;
    mtr::DrainSlot& d = dslots_[f.tenant * 2 + f.aslot];
    if (!dummy && !f.cancelled && d.tile_ops > 0) --d.tile_ops;
    if (dummy || f.ops_issued == f.ops_total) {
      if (!dummy) drain_starts_[cycle_ + kTileToDrain].push_back(index);
      iter_order_.pop_front();
    }
    return f.tenant;
  }

  // A drain hold of the count shown for a tenant, in the order a scheduler would find them
  void start_hold() {
    const uint32_t counts = top_->adm_sch_drain_cnt;
    const int first = static_cast<int>(rng_() % kTen);
    for (int k = 0; k < kTen; ++k) {
      const int t = (first + k) % kTen;
      const int count = static_cast<int>((counts >> (t * kCountW)) & ((1u << kCountW) - 1));
      if (count == 0) continue;
      hold_.active = true;
      hold_.tenant = t;
      hold_.left = count;
      hold_.batch = slot_batch_[t * 2 + exp_aslot_[t]];
      hold_.timed = dslots_[(t * 2 + exp_aslot_[t]) ^ 1].tile_ops == 0;
      return;
    }
  }

  // DRAIN MODEL
  // Decision of this cycle, seen on adm_dm_valid in the next, and the slots and counts of the next
  // cycle.
  void model_drain(bool busy_next) {
    const int64_t now = static_cast<int64_t>(cycle_);
    const unsigned reset = static_cast<unsigned>(top_->csr_ten_rst | top_->csr_ten_in_rst);
    auto own = owner_of_slot_.find(static_cast<uint64_t>(now - kOwnDelay));
    const int owner = (now < kOwnDelay || own == owner_of_slot_.end()) ? -1 : own->second;
    expect_slot_ = -1;
    if (!busy_next) {
      const int pick = mtr::admm_drain_pick(dslots_, owner, reset);
      if (pick >= 0) {
        const int oldest = mtr::admm_drain_pick(dslots_, -1, reset);
        if (owner >= 0 && pick / 2 == owner && oldest / 2 != owner) ++stats.owner_ahead;
        if (owner >= 0 && pick / 2 != owner) ++stats.fallback;
        if (dslots_[pick ^ 1].left > 0) ++stats.two_draining;
        if (dslots_[pick ^ 1].left > 0 && (pick & 1)) ++stats.second_older;
        expect_slot_ = pick;
        --dslots_[pick].left;
      }
    }
    for (int s = 0; s < kSlots; ++s) {
      if ((top_->csr_ten_rst >> (s / 2)) & 1) dslots_[s] = mtr::DrainSlot{};
    }

    // Slots draining from the next cycle
    auto starts = drain_starts_.find(cycle_ + 1);
    if (starts != drain_starts_.end()) {
      for (int i : starts->second) {
        const Batch& b = batches_[i];
        if (b.cancelled) continue;
        mtr::DrainSlot& d = dslots_[b.tenant * 2 + b.aslot];
        if (d.left > 0) fail("batch " + std::to_string(b.id) + " drains into a draining slot");
        d.left = b.nvec;
        d.since = cycle_ + 1;
      }
      drain_starts_.erase(starts);
    }

    // Tags of the slots whose demapper cycles are still to come
    for (int t = 0; t < kTen; ++t) {
      int owned = 0;
      for (int64_t g = std::max<int64_t>(0, now + 1 - kOwnDelay); g <= now; ++g) {
        auto tag = owner_of_slot_.find(static_cast<uint64_t>(g));
        if (tag != owner_of_slot_.end() && tag->second == t) ++owned;
      }
      exp_cnt_[t] = mtr::admm_drain_count(dslots_, t, owned, (reset >> t) & 1u, &exp_aslot_[t]);
      const mtr::DrainSlot& shown = dslots_[t * 2 + exp_aslot_[t]];
      if (shown.left > owned && dslots_[(t * 2 + exp_aslot_[t]) ^ 1].tile_ops > 0) ++stats.coming_ops;
    }
    exp_valid_ = true;
    if (now + 1 > kOwnDelay) {
      owner_of_slot_.erase(owner_of_slot_.begin(), owner_of_slot_.lower_bound(static_cast<uint64_t>(now + 1 - kOwnDelay)));
    }
  }

  void check_counts() {
    if (!exp_valid_) return;
    const uint32_t counts = top_->adm_sch_drain_cnt;
    const uint32_t aslots = top_->adm_sch_drain_aslot;
    for (int t = 0; t < kTen; ++t) {
      const int count = static_cast<int>((counts >> (t * kCountW)) & ((1u << kCountW) - 1));
      const int aslot = static_cast<int>((aslots >> t) & 1u);
      if (count != exp_cnt_[t] || aslot != exp_aslot_[t]) {
        char text[120];
        std::snprintf(text, sizeof text, "tenant %d drain count %d slot %d, expected %d slot %d", t, count, aslot,
                      exp_cnt_[t], exp_aslot_[t]);
        fail(text);
      }
      if (exp_cnt_[t] > 0) ++stats.counts;
      // A hold of the count shown leaves nothing to offer for that slot from the next cycle on.
      auto held = held_.find(slot_batch_[t * 2 + aslot]);
      if (count > 0 && held != held_.end() && cycle_ > held->second) {
        fail("tenant " + std::to_string(t) + " shows a count again after a hold of its full count");
      }
    }
  }

  // The slot shown with a count drains within the owned cycles of a hold of that count, when no
  // tile op of the tenant's other slot was left to come.
  void check_holds() {
    for (auto it = hold_checks_.begin(); it != hold_checks_.end();) {
      const Batch& b = batches_[it->first];
      if (b.received == b.nvec) {
        ++stats.holds;
        it = hold_checks_.erase(it);
      } else if (b.cancelled) {
        it = hold_checks_.erase(it);
      } else if (cycle_ > it->second) {
        fail("batch " + std::to_string(b.id) + " not drained by the end of its hold");
        it = hold_checks_.erase(it);
      } else {
        ++it;
      }
    }
  }

  // The final vector of this cycle goes to the slot the model chose in the cycle before.
  void check_output() {
    const int want = expect_slot_;
    if (!top_->adm_dm_valid) {
      if (want >= 0) fail("free demapper cycle without a final vector, slot " + std::to_string(want) + " drains");
      return;
    }
    if (want < 0) {
      fail("final vector in a demapper cycle that the model gives to no slot");
      return;
    }
    const int meta = top_->adm_dm_meta;
    const int tenant = meta & 3;
    const int aslot = (meta >> kOpmAslot) & 1;
    if (tenant * 2 + aslot != want) {
      fail("final vector of slot " + std::to_string(tenant * 2 + aslot) + ", expected slot " + std::to_string(want));
      return;
    }
    Batch* b = &batches_[slot_batch_[want]];
    if (b->received >= b->nvec) {
      fail("final vector of batch " + std::to_string(b->id) + " after its last");
      return;
    }
    const int v = b->received++;
    ++vectors;
    int want_meta = batch_meta(*b);
    if (v == 0) want_meta |= 1 << kOpmFirst;
    if (v + 1 == b->nvec) want_meta |= 1 << kOpmLastB;
    if (v + 1 != b->nvec) want_meta &= ~(1 << kOpmLastJ);
    if (meta != want_meta) {
      char text[120];
      std::snprintf(text, sizeof text, "batch %d vector %d meta %05x expected %05x", b->id, v, meta, want_meta);
      fail(text);
    }
    const mtr::CVec got = mtr::unpack_cvec16(get_bits(top_->adm_dm_x, kLvecW), kLay);
    const int64_t box = box_of(b->mod);
    for (int k = 0; k < kLay; ++k) {
      if (std::abs(got[k].re) > box || std::abs(got[k].im) > box) fail("final value outside the box");
    }
    ++compared;
    if (got != b->expect[v]) {
      for (int k = 0; k < kLay; ++k) {
        if (got[k] != b->expect[v][k]) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "batch %d mod %d K %d vector %d layer %d got (%" PRId64 ", %" PRId64
                        ") expected (%" PRId64 ", %" PRId64 ")",
                        b->id, b->mod, b->iter, v, k, got[k].re, got[k].im, b->expect[v][k].re,
                        b->expect[v][k].im);
          fail(text);
          break;
        }
      }
    }
  }

  static int64_t box_of(int mod) {
    static const int64_t kBox[4] = {2896, 3886, 4424, 4712};
    return kBox[mod & 3];
  }

  void edge() {
    ctx_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vmtr_admm> top_;
  uint64_t cycle_ = 0;
  int next_id_ = 0;
  std::vector<Batch> batches_;
  std::map<uint64_t, FullResult> full_results_;
  std::map<uint64_t, TileResult> tile_results_;
  std::deque<PendingTile> pending_tiles_;
  mtr::TileSet tile_active_;
  int first_ops_ = 0;
  std::vector<uint64_t> tile_cycles_;
  std::vector<uint64_t> first_cycles_;
  std::vector<int> start_order_;
  int rst_tenant_ = 0;
  int rst_cycles_ = 0;
  std::deque<int> iter_order_;   // started batches with tile ops to come
  std::map<uint64_t, std::vector<int>> drain_starts_;
  std::map<uint64_t, int> owner_of_slot_;  // owner of each recent array slot, -1 for none
  std::vector<mtr::DrainSlot> dslots_ = std::vector<mtr::DrainSlot>(kSlots);
  int slot_batch_[kSlots] = {};
  int last_owner_ = -1;          // tenant of the last MF op or hold since reset
  int expect_slot_ = -1;
  bool exp_valid_ = false;
  int exp_cnt_[kTen] = {};
  int exp_aslot_[kTen] = {};
  Hold hold_;
  std::vector<std::pair<int, uint64_t>> hold_checks_;  // batch and the last cycle of its drain
  std::map<int, uint64_t> held_;  // batches that had a hold of their whole count, its last slot
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }
  Verilated::commandArgs(argc, argv);
  std::printf("mtr_admm ANT=%d LAY=%d seed=%" PRIu64 "\n", kAnt, kLay, seed);

  Bench bench(seed);
  bench.reset();

  auto random_mod = [&]() { return static_cast<int>(bench.rng()() % 4); };
  auto random_iter = [&](int most) { return 1 + static_cast<int>(bench.rng()() % most); };
  auto require = [&](uint64_t seen, const char* what) {
    if (seen == 0) bench.fail(std::string("no ") + what);
  };

  // every modulation and K, full batches, light back-pressure, idle slots owned by the tenant of
  // the last item and drain holds
  {
    std::vector<Batch> batches;
    for (int mod = 0; mod < 4; ++mod) {
      for (int iter = 1; iter <= 8; ++iter) batches.push_back(bench.make_batch(mod, iter, 48));
    }
    Traffic traffic;
    traffic.mmse_percent = 20;
    traffic.hold_percent = 20;
    const DrainStats before = bench.stats;
    bench.run(batches, traffic);
    require(bench.stats.holds - before.holds, "drain hold checked");
  }
  std::printf("full batches: %" PRIu64 " vectors, %" PRIu64 " tile ops, %d batches without a gap\n",
              bench.vectors, bench.tile_ops, bench.gapless);
  if (bench.gapless == 0) bench.fail("no batch of 48 vectors was checked for gaps");

  // tail batches of 12 and 2-PRB bundles of 24, heavy back-pressure, no owner tags at all
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 24; ++i) {
      const int nvec = (i % 3 == 0) ? 12 : (i % 3 == 1) ? 24 : 12 * (1 + static_cast<int>(bench.rng()() % 4));
      batches.push_back(bench.make_batch(random_mod(), random_iter(8), nvec));
    }
    Traffic traffic;
    traffic.mmse_percent = 70;
    traffic.own = OWN_NONE;
    bench.run(batches, traffic);
  }
  std::printf("short batches: %" PRIu64 " vectors in all\n", bench.vectors);

  // a soft reset of one tenant while its batches fill and iterate
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 12; ++i) batches.push_back(bench.make_batch(random_mod(), random_iter(8), 48));
    Traffic traffic;
    traffic.mmse_percent = 30;
    traffic.reset_after = 300;
    traffic.reset_tenant = batches[4].tenant;
    bench.run(batches, traffic);
  }
  std::printf("soft reset: %" PRIu64 " vectors in all\n", bench.vectors);

  // two tenants whose owner tags alternate in the idle slots, between MMSE ops, with holds
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 18; ++i) {
      const bool large = i % 3 == 0;
      batches.push_back(bench.make_batch(random_mod(), large ? random_iter(2) : 1, large ? 48 : 12, large ? 0 : 1));
    }
    Traffic traffic;
    traffic.mmse_percent = 90;
    traffic.own = OWN_LIST;
    traffic.own_list = {1, 1, 0};
    const DrainStats before = bench.stats;
    bench.run(batches, traffic);
    require(bench.stats.owner_ahead - before.owner_ahead, "owned cycle sent ahead of an older slot");
    require(bench.stats.counts - before.counts, "nonzero drain count");
    require(bench.stats.coming_ops - before.coming_ops, "drain count lowered by tile ops still to come");
  }
  std::printf("two owners: %" PRIu64 " vectors in all\n", bench.vectors);

  // one tenant with both slots draining: short iterations and few free demapper cycles, the
  // larger batches in slot 0 and then in slot 1
  {
    const DrainStats before = bench.stats;
    for (int larger = 0; larger < 2; ++larger) {
      std::vector<Batch> batches;
      for (int i = 0; i < 12; ++i) {
        batches.push_back(bench.make_batch(random_mod(), 1, (i % 2 == larger) ? 48 : 12, 2));
      }
      Traffic traffic;
      traffic.mmse_percent = 90;
      traffic.own = OWN_LIST;
      traffic.own_list = {2, 0};
      traffic.hold_percent = 5;
      bench.run(batches, traffic);
    }
    const uint64_t from_slot1 = bench.stats.second_older - before.second_older;
    require(from_slot1, "vector sent from slot 1 ahead of a draining slot 0");
    require(bench.stats.two_draining - before.two_draining - from_slot1, "vector sent from slot 0 ahead of a draining slot 1");
  }
  std::printf("two draining slots: %" PRIu64 " vectors in all\n", bench.vectors);

  // two tile shadow sets: batches of tenants 0 and 1 mostly alternate, so two batches wait for their
  // first tile op at once, a tenant's next batch waits for its own batch's first tile op, and a
  // soft reset of tenant 1 cancels one of its batches before that op
  {
    std::vector<Batch> batches;
    const int order[] = {0, 1, 0, 1, 1, 0, 1, 0, 0, 1, 0, 1};
    for (int tenant : order) batches.push_back(bench.make_batch(random_mod(), random_iter(3), 48, tenant));
    Traffic traffic;
    traffic.tile_sets = 2;
    traffic.mmse_percent = 30;
    traffic.reset_after = 400;
    traffic.reset_tenant = 1;
    const DrainStats before = bench.stats;
    bench.run(batches, traffic);
    require(bench.stats.two_waiting - before.two_waiting, "cycle with two tenants waiting for a first tile op");
    require(bench.stats.own_wait - before.own_wait, "prefetch held by its tenant's waiting batch");
  }
  std::printf("two tile sets: %" PRIu64 " vectors in all, %" PRIu64 " cycles with two tenants waiting\n",
              bench.vectors, bench.stats.two_waiting);

  // idle slots owned by a tenant without batches, whose cycles fall to the others
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 10; ++i) {
      batches.push_back(bench.make_batch(random_mod(), random_iter(4), 48, static_cast<int>(bench.rng()() % 3)));
    }
    Traffic traffic;
    traffic.mmse_percent = 40;
    traffic.own = OWN_LIST;
    traffic.own_list = {3};
    const DrainStats before = bench.stats;
    bench.run(batches, traffic);
    require(bench.stats.fallback - before.fallback, "owned cycle passed to another tenant");
  }
  std::printf("owner without a drain: %" PRIu64 " vectors in all\n", bench.vectors);

  // a soft reset of a tenant in the middle of a drain, beside other tenants' drains
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 12; ++i) {
      batches.push_back(bench.make_batch(random_mod(), random_iter(3), 48, i % 3));
    }
    Traffic traffic;
    traffic.mmse_percent = 80;
    traffic.reset_after = 200;
    traffic.reset_tenant = 1;
    traffic.reset_draining = true;
    traffic.hold_percent = 10;
    const DrainStats before = bench.stats;
    bench.run(batches, traffic);
    require(bench.stats.reset_mid_drain - before.reset_mid_drain, "soft reset in the middle of a drain");
  }
  std::printf("soft reset mid-drain: %" PRIu64 " vectors in all\n", bench.vectors);
  std::printf("drain: %" PRIu64 " owned vectors ahead of older slots, %" PRIu64 " owned cycles passed on, %" PRIu64
              " vectors beside a second draining slot (%" PRIu64 " from slot 1), %" PRIu64 " holds, %" PRIu64
              " nonzero counts, %" PRIu64 " counts lowered by tile ops to come\n",
              bench.stats.owner_ahead, bench.stats.fallback, bench.stats.two_draining, bench.stats.second_older,
              bench.stats.holds, bench.stats.counts, bench.stats.coming_ops);

  std::printf("DL headers: %" PRIu64 " of kind ADMM named a slot in use\n", bench.dl_hits);
  if (bench.dl_hits == 0) bench.fail("no DL header of kind ADMM named a slot in use");

  if (bench.vectors == 0) bench.fail("no final vector");
  if (bench.failures == 0) {
    std::printf("PASS mtr_admm %" PRIu64 " final vectors bit-exact\n", bench.compared);
    return 0;
  }
  std::printf("FAIL mtr_admm %d failures\n", bench.failures);
  return 1;
}
