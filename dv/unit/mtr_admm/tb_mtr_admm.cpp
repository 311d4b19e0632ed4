// mtr_admm between an emulated scheduler and array: every modulation and K = 1 to 8, batches of
// 12 to 48 vectors filling while others iterate, random demapper back-pressure and soft resets.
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
constexpr uint64_t kWatchdog = 400000;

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
  int received = 0;
  int mf_sent = 0;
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

  Batch make_batch(int mod, int iter, int nvec) {
    Batch b;
    b.id = next_id_++;
    b.tenant = static_cast<int>(rng_() % kTen);
    b.jid = static_cast<int>(rng_() % 16);
    b.mod = mod;
    b.iter = iter;
    b.nvec = nvec;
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

  // Runs the batches to the end. mmse_percent is the share of free array cycles given to MMSE ops,
  // which take the demapper from the drain. reset_after > 0 soft-resets reset_tenant then.
  void run(std::vector<Batch> batches, int mmse_percent, uint64_t reset_after = 0, int reset_tenant = 0) {
    batches_ = std::move(batches);
    size_t next_pf = 0;
    int pf_batch = -1;        // prefetched, not started
    uint64_t pf_cycle = 0;
    std::deque<int> filling;  // started, MF ops still to issue
    bool tile_next = false;
    bool shadow_full = false;
    bool reserved[kSlots] = {};
    const uint64_t start_cycle = cycle_;
    bool reset_done = reset_after == 0;

    while (true) {
      if (cycle_ - start_cycle > kWatchdog) {
        fail("watchdog");
        break;
      }
      bool all_done = next_pf == batches_.size() && pf_batch < 0 && filling.empty();
      for (const auto& b : batches_) {
        if (!b.cancelled && b.received < b.nvec) all_done = false;
      }
      if (all_done && top_->adm_sch_slot_busy == 0 && tile_results_.empty()) break;

      clear_inputs();
      bool cancel_now = false;

      // SOFT RESET
      // The reset waits for a filling batch of the tenant, which has not issued its first tile op.
      bool tenant_filling = false;
      for (int i : filling) tenant_filling |= batches_[i].tenant == reset_tenant;
      if (!reset_done && cycle_ - start_cycle >= reset_after && tenant_filling) {
        reset_done = true;
        cancel_now = true;
        soft_reset(reset_tenant);
        for (int s = 0; s < 2; ++s) reserved[reset_tenant * 2 + s] = false;
        filling.erase(std::remove_if(filling.begin(), filling.end(),
                                     [&](int i) { return batches_[i].tenant == reset_tenant; }),
                      filling.end());
        if (pf_batch >= 0 && batches_[pf_batch].tenant == reset_tenant) {
          // the scheduler drops a prefetched record of a reset tenant
          batches_[pf_batch].cancelled = true;
          shadow_full = false;
          pf_batch = -1;
        }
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
      top_->ap_dm_busy_next = full_results_.count(cycle_ + 1) && full_results_[cycle_ + 1].mmse;
      auto tile = tile_results_.find(cycle_);
      if (tile != tile_results_.end()) {
        top_->ap_adm_valid = 1;
        top_->ap_adm_tag = tile->second.tag;
        put_bits(top_->ap_adm_x, tile->second.x);
        tile_results_.erase(tile);
      }

      // PREFETCH: one record at a time, into a free tile shadow set and an idle slot
      if (pf_batch < 0 && !shadow_full && next_pf < batches_.size() && rst_cycles_ == 0) {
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
          put_bits(top_->ap_dm_hdr, word);
          tile_shadow_ = b.set;
          shadow_full = true;
          pf_batch = static_cast<int>(next_pf++);
          pf_cycle = cycle_;
        }
      } else {
        mtr::Bits junk(kCmemW);
        for (int i = 0; i < kCmemW; i += 32) junk.set(i, 32, static_cast<uint32_t>(rng_()));
        put_bits(top_->ap_dm_hdr, junk);
      }

      // FULL OP IN THIS CYCLE, unless mtr_admm claimed it
      // At most one batch fills at a time, because the next prefetch waits for its first tile op.
      if (!tile_next) {
        int issue = -1;
        bool start = false;
        if (!filling.empty()) {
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
        } else if (static_cast<int>(rng_() % 100) < mmse_percent) {
          FullResult r;
          r.mmse = true;
          r.meta = static_cast<int>(rng_() & 0xFFFF) | (kPathMmse << kOpmPathLsb);
          r.x = mtr::Bits(kLvecW);
          full_results_[cycle_ + kFullLatency] = r;
        }
      }

      top_->eval();

      // OUTPUTS OF THIS CYCLE
      if (top_->adm_ap_tile_valid) {
        if (!tile_next) fail("tile op without a claim");
        PendingTile p;
        p.cycle = cycle_;
        p.tag = top_->adm_ap_tile_tag;
        if (top_->adm_ap_tile_first) {
          if (!shadow_full) fail("first tile op without a loaded tile set");
          tile_active_ = tile_shadow_;
          shadow_full = false;
          ++first_ops_;
        }
        p.set = tile_active_;
        pending_tiles_.push_back(p);
        ++tile_ops;
      }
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
      if (top_->adm_dm_valid) check_output();
      if (cancel_now) {
        // from the cycle after the pulse no final vector of the tenant may leave
        for (auto& b : batches_) {
          if (b.tenant == reset_tenant && b.aslot >= 0 && b.received < b.nvec) b.cancelled = true;
        }
      }
      if (top_->adm_ap_tile_valid) tile_cycles_.push_back(cycle_);
      if (top_->adm_ap_tile_valid && top_->adm_ap_tile_first) first_cycles_.push_back(cycle_);
      tile_next = top_->adm_sch_tile_next;

      full_results_.erase(cycle_);
      edge();
    }
    for (const auto& b : batches_) {
      if (!b.cancelled && b.received != b.nvec) fail("batch " + std::to_string(b.id) + " incomplete");
    }
    if (!reset_done) fail("the soft reset found no filling batch of its tenant");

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
  }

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
  }

  void check_output() {
    const int meta = top_->adm_dm_meta;
    const int tenant = meta & 3;
    const int aslot = (meta >> kOpmAslot) & 1;
    Batch* b = nullptr;
    for (auto& c : batches_) {
      if (c.tenant == tenant && c.aslot == aslot && !c.cancelled && c.received < c.nvec &&
          c.mf_sent == c.nvec) {
        if (b == nullptr || c.id < b->id) b = &c;
      }
    }
    if (b == nullptr) {
      fail("final vector of no running batch");
      return;
    }
    const int v = b->received++;
    ++vectors;
    int want = batch_meta(*b);
    if (v == 0) want |= 1 << kOpmFirst;
    if (v + 1 == b->nvec) want |= 1 << kOpmLastB;
    if (v + 1 != b->nvec) want &= ~(1 << kOpmLastJ);
    if (meta != want) {
      char text[120];
      std::snprintf(text, sizeof text, "batch %d vector %d meta %05x expected %05x", b->id, v, meta, want);
      fail(text);
    }
    const mtr::CVec got = mtr::unpack_cvec16(get_bits(top_->adm_dm_x, kLvecW), kLay);
    const int64_t box = box_of(b->mod);
    for (int k = 0; k < kLay; ++k) {
      if (std::abs(got[k].re) > box || std::abs(got[k].im) > box) fail("final value outside the box");
    }
    {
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
  mtr::TileSet tile_shadow_;
  mtr::TileSet tile_active_;
  int first_ops_ = 0;
  std::vector<uint64_t> tile_cycles_;
  std::vector<uint64_t> first_cycles_;
  std::vector<int> start_order_;
  int rst_tenant_ = 0;
  int rst_cycles_ = 0;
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

  // every modulation and K, full batches, light back-pressure
  {
    std::vector<Batch> batches;
    for (int mod = 0; mod < 4; ++mod) {
      for (int iter = 1; iter <= 8; ++iter) batches.push_back(bench.make_batch(mod, iter, 48));
    }
    bench.run(batches, 20);
  }
  std::printf("full batches: %" PRIu64 " vectors, %" PRIu64 " tile ops, %d batches without a gap\n",
              bench.vectors, bench.tile_ops, bench.gapless);
  if (bench.gapless == 0) bench.fail("no batch of 48 vectors was checked for gaps");

  // tail batches of 12 and 2-PRB bundles of 24, heavy back-pressure
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 24; ++i) {
      const int nvec = (i % 3 == 0) ? 12 : (i % 3 == 1) ? 24 : 12 * (1 + static_cast<int>(bench.rng()() % 4));
      batches.push_back(bench.make_batch(static_cast<int>(bench.rng()() % 4),
                                         1 + static_cast<int>(bench.rng()() % 8), nvec));
    }
    bench.run(batches, 70);
  }
  std::printf("short batches: %" PRIu64 " vectors in all\n", bench.vectors);

  // a soft reset of one tenant while its batches fill and iterate
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 12; ++i) {
      batches.push_back(bench.make_batch(static_cast<int>(bench.rng()() % 4),
                                         1 + static_cast<int>(bench.rng()() % 8), 48));
    }
    const int tenant = batches[4].tenant;
    bench.run(batches, 30, 300, tenant);
  }
  std::printf("soft reset: %" PRIu64 " vectors in all\n", bench.vectors);

  if (bench.vectors == 0) bench.fail("no final vector");
  if (bench.failures == 0) {
    std::printf("PASS mtr_admm %" PRIu64 " final vectors bit-exact\n", bench.compared);
    return 0;
  }
  std::printf("FAIL mtr_admm %d failures\n", bench.failures);
  return 1;
}
