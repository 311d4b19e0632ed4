// Random uplink, matched-filter, downlink and tile ops through mtr_apply, with prefetches and
// drops, checked bit-exact against the reference model and against the timing of the spec.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vmtr_apply.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = 4;
constexpr int kLatency = 9;       // ap_dm_* after the op
constexpr int kWideLatency = 7;   // ap_dl_* and ap_adm_* after the op
constexpr int kHeaderDelay = 4;   // ap_dm_hdr_valid after the prefetch accept
constexpr int kCmemW = 64 * kLay;
constexpr int kRecCWords = 3 * kAnt / 8;
constexpr int kRecWords = kRecCWords + 1;
constexpr int kSideWords = (3 * kLay + 7) / 8;
constexpr int kCmemDepth = 8 * kAnt * kLay;
constexpr int kTiles = kAnt / kLay;
constexpr int kOpmFirst = 13;
constexpr int kOpmLastB = 14;
constexpr int kOpmLayLsb = 8;
constexpr int kOpmPathLsb = 16;
constexpr int kOpmAslot = 18;
constexpr int kPathMmse = 0;
constexpr int kPathAdmm = 1;
constexpr int kPathDl = 2;
constexpr uint64_t kWatchdog = 200000;

mtr::Sizes sizes() { return mtr::Sizes{kAnt, kLay, kTen}; }

// BIT ACCESS ON VERILATOR WIDE SIGNALS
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

// One batch: its record in cmem, the record as read, and its ops.
struct Batch {
  int path = kPathMmse;
  mtr::Record served;  // as stored in cmem
  mtr::Record rec;     // as read, a faulted word zero
  mtr::TileSet tiles;  // tile set as read, ADMM records only
  int kind = mtr::KIND_MMSE;
  int addr = 0;
  int side_addr = 0;
  int tenant = 0;
  bool job_start = false;  // first batch of its job
  bool ul = true;          // batch of an UL job
  int aslot = 0;
  int layers = kLay;
  int fault_word = -1;  // word of the read sequence that faults
  bool drop = false;    // prefetched and then dropped, no ops
  bool dummy = false;   // one first tile op with u = 0
  std::vector<mtr::CVec> vecs;
  std::vector<std::vector<mtr::CVec>> tile_u;  // per tile op, one u vector per tile

  std::vector<int> read_addrs() const {
    std::vector<int> a;
    for (int w = 0; w < kRecWords; ++w) a.push_back(addr + w);
    if (kind == mtr::KIND_ADMM)
      for (int w = 0; w < kSideWords; ++w) a.push_back(side_addr + w);
    return a;
  }
};

struct Expect {
  uint64_t cycle = 0;
  int meta = 0;
  int tag = 0;
  mtr::Bits data;
  bool job_start = false;  // ap_dl_job_start
};

struct Options {
  int tile_percent = 0;   // chance of a tile op in a cycle where one is ready
  bool saturating = false;
  bool tile_wait = false;  // an ADMM batch's tile ops wait until the next ADMM record is loaded
};

// Tile shadow set events of one run, as the bench's own count saw them.
struct TileStats {
  int most_loaded = 0;   // largest number of loaded tile sets
  int newer_drops = 0;   // drops of an ADMM record while the older tile set waited for its tile op
  int dummies = 0;       // first tile ops with u = 0 that end their batch
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmtr_apply>(ctx_.get());
  }

  int failures = 0;
  uint64_t dl_job_starts = 0;

  void fail(const std::string& what) {
    if (failures < 20) std::printf("FAIL %s (cycle %" PRIu64 ")\n", what.c_str(), cycle_);
    ++failures;
  }

  void reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->sch_ap_pf_valid = 0;
    top_->sch_ap_pf_aslot = 0;
    top_->sch_ap_pf_drop = 0;
    top_->sch_ap_op_valid = 0;
    top_->adm_ap_tile_valid = 0;
    top_->adm_ap_tile_first = 0;
    top_->cm_ap_rd_valid = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) edge();
    top_->rst_n = 1;
    top_->eval();
    edge();
  }

  mtr::CVec random_vec(int n, bool saturating) {
    mtr::CVec v(n);
    for (auto& s : v) {
      if (saturating) {
        s.re = (rng_() & 1) ? 32767 : -32768;
        s.im = (rng_() & 1) ? 32767 : -32768;
      } else {
        s.re = static_cast<int64_t>(rng_() % 65536) - 32768;
        s.im = static_cast<int64_t>(rng_() % 65536) - 32768;
      }
    }
    return v;
  }

  mtr::CMat random_coefs(int n, bool saturating) {
    mtr::CMat c(n);
    for (auto& e : c) {
      if (saturating) {
        e.re = (rng_() & 1) ? 2047 : -2048;
        e.im = (rng_() & 1) ? 2047 : -2048;
      } else {
        e.re = static_cast<int64_t>(rng_() % 4096) - 2048;
        e.im = static_cast<int64_t>(rng_() % 4096) - 2048;
      }
    }
    return c;
  }

  int random_shift(bool saturating) {
    if (saturating) return static_cast<int>(rng_() % 12);
    const int pick = static_cast<int>(rng_() % 10);
    return pick < 6 ? 14 + static_cast<int>(rng_() % 10) : static_cast<int>(rng_() % 64);
  }

  // A batch of the given path. Matched-filter batches read ADMM records, downlink batches ZF
  // records. A fault hits one coefficient word, or a side word of an ADMM record.
  Batch make_batch(int path, int nvec, int tile_ops, bool fault, bool saturating) {
    Batch b;
    b.path = path;
    b.kind = path == kPathAdmm ? mtr::KIND_ADMM : path == kPathDl ? mtr::KIND_ZF : mtr::KIND_MMSE;
    b.tenant = static_cast<int>(rng_() % kTen);
    b.job_start = rng_() % 2 == 0;
    b.ul = path != kPathDl;
    b.aslot = static_cast<int>(rng_() % 2);
    b.layers = 1 + static_cast<int>(rng_() % kLay);

    mtr::Header h;
    h.kind = b.kind;
    h.layers = b.layers;
    h.shift = random_shift(saturating);
    h.tshift = random_shift(saturating);
    h.vexp = -5;
    h.beta = static_cast<int64_t>(rng_() % (1u << 24));
    h.mu.assign(kLay, 0);
    h.v.assign(kLay, 0);
    for (int k = 0; k < kLay; ++k) {
      h.mu[k] = static_cast<int>(rng_() & 0xFFFF);
      h.v[k] = static_cast<int>(rng_() & 0xFFFF);
    }
    b.served = mtr::record_pack(sizes(), h, random_coefs(kLay * kAnt, saturating));
    if (b.kind == mtr::KIND_ADMM) {
      mtr::TileSet t;
      t.a = random_coefs(kLay * kLay, saturating);
      t.tshift = h.tshift;
      b.served.side = mtr::tile_words(sizes(), t);
    }
    if (fault) {
      const int words = b.kind == mtr::KIND_ADMM ? kRecWords + kSideWords : kRecWords;
      b.fault_word = 1 + static_cast<int>(rng_() % (words - 1));
    }
    b.rec = b.served;
    if (b.fault_word >= kRecWords) {
      b.rec.side[b.fault_word - kRecWords] = mtr::Bits(kCmemW);
    } else if (b.fault_word > 0) {
      b.rec.words[b.fault_word] = mtr::Bits(kCmemW);
    }
    if (b.kind == mtr::KIND_ADMM) b.tiles = mtr::tile_set(sizes(), b.rec);

    const int width = path == kPathDl ? kLay : kAnt;
    for (int v = 0; v < nvec; ++v) b.vecs.push_back(random_vec(width, saturating));
    for (int op = 0; op < tile_ops; ++op) {
      std::vector<mtr::CVec> u;
      for (int t = 0; t < kTiles; ++t) u.push_back(random_vec(kLay, saturating));
      b.tile_u.push_back(u);
    }
    return b;
  }

  Batch make_drop(int path) {
    Batch b = make_batch(path, 0, 0, false, false);
    b.drop = true;
    return b;
  }

  // An ADMM batch cancelled before its first tile op: mtr_admm still sends that one op, with u = 0.
  Batch make_dummy(int nvec) {
    Batch b = make_batch(kPathAdmm, nvec, 1, false, false);
    for (mtr::CVec& u : b.tile_u[0]) u.assign(kLay, mtr::CInt{});
    b.dummy = true;
    return b;
  }

  // Runs the batches in order. Each batch is prefetched as soon as the array takes it. The tile
  // ops of an ADMM batch start after its first matched-filter op and are mixed with full ops.
  TileStats run(std::vector<Batch>& batches, const Options& opt) {
    place(batches);
    TileStats stats;

    // With tile_wait, batch n's tile ops start once the records up to the next ADMM batch that
    // is not dropped are loaded, so two tile sets are loaded before n's first tile op.
    std::vector<size_t> tile_gate(batches.size(), 0);
    for (size_t n = 0; n < batches.size(); ++n) {
      if (!opt.tile_wait) continue;
      tile_gate[n] = batches.size();
      for (size_t m = n + 1; m < batches.size(); ++m) {
        if (batches[m].path == kPathAdmm && !batches[m].drop) {
          tile_gate[n] = m + 1;
          break;
        }
      }
    }

    size_t pf_next = 0;
    size_t op_batch = 0;
    size_t op_index = 0;
    size_t loaded = 0;
    int pf_active = -1;
    uint64_t pf_accept = 0;
    size_t pf_read = 0;
    std::deque<size_t> sessions;  // ADMM batches whose tile ops are still to issue
    size_t tile_index = 0;
    bool full_shadow = false;     // the array's shadow sets as the spec describes them
    int tile_sets = 0;            // loaded tile shadow sets, two at most
    int full_free_at = -1;        // cycles until a pending release shows on the ready flags
    int tile_free_at = -1;
    uint64_t ops_issued = 0;
    uint64_t gaps = 0;
    uint64_t tile_ops = 0;
    const uint64_t start = cycle_;

    auto pending = [&]() {
      return op_batch < batches.size() || !sessions.empty() || !dm_.empty() || !dl_.empty() ||
             !adm_.empty() || !operands_.empty();
    };

    while (pending()) {
      if (cycle_ - start > kWatchdog) {
        fail("watchdog, the array stopped making progress");
        return stats;
      }

      // READY FLAGS
      // A prefetch runs until its last word has returned, and its done pulse fills the shadow sets.
      const bool done_due = pf_active >= 0 &&
          cycle_ == pf_accept + batches[pf_active].read_addrs().size() + 3;
      if (done_due) {
        full_shadow = true;
        if (batches[pf_active].kind == mtr::KIND_ADMM) ++tile_sets;
      }
      stats.most_loaded = std::max(stats.most_loaded, tile_sets);
      const bool running = pf_active >= 0 && !done_due;
      if (static_cast<bool>(top_->ap_sch_pf_ready) != (!running && !full_shadow)) fail("ap_sch_pf_ready");
      if (static_cast<bool>(top_->ap_sch_pf_tready) != (!running && tile_sets < 2)) fail("ap_sch_pf_tready");

      // PREFETCH, an ADMM record only into a free tile shadow set
      top_->sch_ap_pf_valid = 0;
      if (pf_next < batches.size() && pf_active < 0 && top_->ap_sch_pf_ready &&
          (batches[pf_next].kind != mtr::KIND_ADMM || top_->ap_sch_pf_tready)) {
        const Batch& b = batches[pf_next];
        top_->sch_ap_pf_valid = 1;
        top_->sch_ap_pf_tenant = b.tenant;
        top_->sch_ap_pf_job_start = b.job_start;
        top_->sch_ap_pf_ul = b.ul;
        top_->sch_ap_pf_addr = b.addr;
        top_->sch_ap_pf_aslot = b.aslot;
        pf_active = static_cast<int>(pf_next);
        pf_accept = cycle_;
        pf_read = 0;
        ++pf_next;
      }

      // OPS
      top_->sch_ap_op_valid = 0;
      top_->sch_ap_pf_drop = 0;
      top_->adm_ap_tile_valid = 0;
      top_->adm_ap_tile_first = 0;
      const bool full_ready = op_batch < batches.size() && loaded > op_batch;
      const bool tile_ready = !sessions.empty() && (tile_index != 0 || loaded >= tile_gate[sessions.front()]);
      bool take_tile = tile_ready && static_cast<int>(rng_() % 100) < opt.tile_percent;
      if (tile_ready && !full_ready) take_tile = true;
      bool issued = false;

      if (take_tile) {
        const Batch& b = batches[sessions.front()];
        const int tag = static_cast<int>(rng_() & 0xFFFF);
        top_->adm_ap_tile_valid = 1;
        top_->adm_ap_tile_first = tile_index == 0;
        top_->adm_ap_tile_tag = tag;
        if (tile_index == 0) {
          --tile_sets;
          stats.dummies += b.dummy;
        }
        Expect e;
        e.cycle = cycle_ + kWideLatency;
        e.tag = tag;
        e.data = mtr::tile_vector_bits(sizes(), mtr::tile_op(sizes(), b.tiles, b.tile_u[tile_index]));
        adm_.push_back(e);
        operands_.push_back({cycle_ + 2, Operand{kOperandU, mtr::tile_vector_bits(sizes(), b.tile_u[tile_index])}});
        issued = true;
        ++tile_ops;
        if (++tile_index == b.tile_u.size()) {
          tile_index = 0;
          sessions.pop_front();
        }
      } else if (full_ready && batches[op_batch].drop) {
        const Batch& b = batches[op_batch];
        top_->sch_ap_pf_drop = 1;
        full_free_at = 1;
        if (b.kind == mtr::KIND_ADMM) {
          tile_free_at = 1;
          if (tile_sets == 2) ++stats.newer_drops;
        }
        ++op_batch;
      } else if (full_ready) {
        const Batch& b = batches[op_batch];
        int meta = (b.tenant & 3) | ((static_cast<int>(op_index) & 15) << 2) | ((b.layers & 31) << kOpmLayLsb) |
                   (b.path << kOpmPathLsb) | (b.aslot << kOpmAslot);
        if (op_index == 0) meta |= 1 << kOpmFirst;
        if (op_index + 1 == b.vecs.size()) meta |= 1 << kOpmLastB;
        top_->sch_ap_op_valid = 1;
        top_->sch_ap_op_meta = meta;
        if (op_index == 0) {
          full_free_at = 2;
          if (b.kind == mtr::KIND_ADMM && !b.tile_u.empty()) sessions.push_back(op_batch);
        }
        Expect e;
        e.meta = meta;
        if (b.path == kPathDl) {
          e.cycle = cycle_ + kWideLatency;
          e.job_start = b.job_start && op_index == 0;
          e.data = mtr::pack_cvec16(mtr::dl_apply(sizes(), b.rec, b.vecs[op_index], b.layers));
          dl_.push_back(e);
          operands_.push_back({cycle_ + 2, Operand{kOperandLayer, mtr::pack_cvec16(b.vecs[op_index])}});
        } else {
          e.cycle = cycle_ + kLatency;
          e.data = mtr::pack_cvec16(mtr::apply(sizes(), b.rec, b.vecs[op_index], b.layers));
          dm_.push_back(e);
          operands_.push_back({cycle_ + 2, Operand{kOperandAntenna, mtr::pack_cvec16(b.vecs[op_index])}});
        }
        issued = true;
        ++ops_issued;
        if (++op_index == b.vecs.size()) {
          op_index = 0;
          ++op_batch;
        }
      }
      // A cycle without any op while the current batch still has ops is a gap.
      if (!issued && op_index != 0) ++gaps;

      // OPERANDS TWO CYCLES AFTER THEIR OP, junk on the ports the op does not use
      drive_operands();

      // CMEM ANSWER TWO CYCLES AFTER THE READ
      top_->cm_ap_rd_valid = 0;
      top_->cm_ap_rd_fault = 0;
      if (!reads_.empty() && reads_.front().first + 2 == cycle_) {
        const int addr = reads_.front().second;
        reads_.pop_front();
        top_->cm_ap_rd_valid = 1;
        const bool fault = faults_.count(addr) != 0;
        top_->cm_ap_rd_fault = fault;
        put_bits(top_->cm_ap_rd_data, fault ? mtr::Bits(kCmemW) : memory_.at(addr));
      }

      top_->eval();

      // SAMPLE BEFORE THE EDGE
      if (top_->ap_cm_rd_valid) {
        if (pf_active < 0) {
          fail("cmem read outside a prefetch");
        } else {
          const Batch& b = batches[pf_active];
          const std::vector<int> seq = b.read_addrs();
          if (pf_read >= seq.size() || static_cast<int>(top_->ap_cm_rd_addr) != seq[pf_read])
            fail("cmem read address out of sequence");
          if (static_cast<int>(top_->ap_cm_rd_tenant) != b.tenant) fail("cmem read tenant");
          reads_.push_back({cycle_, static_cast<int>(top_->ap_cm_rd_addr)});
          ++pf_read;
        }
      }
      if (top_->ap_dm_hdr_valid) {
        const Batch& b = batches[pf_active >= 0 ? pf_active : static_cast<int>(pf_next) - 1];
        if (cycle_ != pf_accept + kHeaderDelay) fail("header timing");
        if (get_bits(top_->ap_dm_hdr, kCmemW) != b.rec.words[0]) fail("forwarded header differs from word 0");
        if (static_cast<int>(top_->ap_dm_hdr_tenant) != b.tenant) fail("header tenant");
        if (static_cast<int>(top_->ap_dm_hdr_aslot) != b.aslot) fail("header ADMM slot");
        if (static_cast<bool>(top_->ap_dm_hdr_job_start) != b.job_start) fail("header job start");
        if (static_cast<bool>(top_->ap_dm_hdr_ul) != b.ul) fail("header direction");
        ++headers_;
      }
      if (static_cast<bool>(top_->ap_sch_pf_done) != done_due) fail("ap_sch_pf_done timing");
      if (done_due) {
        const Batch& b = batches[pf_active];
        if (static_cast<bool>(top_->ap_sch_pf_fault) != (b.fault_word >= 0)) fail("prefetch fault flag");
        if (static_cast<int>(top_->ap_sch_pf_kind) != b.kind) fail("prefetch record kind");
        if (pf_read != b.read_addrs().size()) fail("prefetch done before every word was read");
        ++loaded;
        pf_active = -1;
      }
      check_outputs();

      edge();

      // RELEASES SEEN ON THE READY FLAGS
      if (full_free_at > 0 && --full_free_at == 0) full_shadow = false;
      if (tile_free_at > 0 && --tile_free_at == 0) --tile_sets;
    }

    std::printf("%" PRIu64 " full ops and %" PRIu64 " tile ops over %" PRIu64 " cycles, %" PRIu64
                " gaps inside batches, %d headers\n",
                ops_issued, tile_ops, cycle_ - start, gaps, headers_);
    if (gaps != 0) fail("ops of one batch did not issue back to back");
    if (headers_ != static_cast<int>(batches.size())) fail("header count");
    headers_ = 0;
    if (tile_sets != 0) fail("tile shadow sets left loaded after the run");
    return stats;
  }

  uint64_t outputs() const { return outputs_; }
  uint64_t cycle() const { return cycle_; }

 private:
  enum OperandPort { kOperandAntenna, kOperandLayer, kOperandU };
  struct Operand {
    OperandPort port;
    mtr::Bits bits;
  };

  // Records of one run at consecutive addresses from a random base, side slots after them.
  void place(std::vector<Batch>& batches) {
    memory_.clear();
    faults_.clear();
    int need = 0;
    for (const Batch& b : batches) need += kRecWords + (b.kind == mtr::KIND_ADMM ? kSideWords : 0);
    if (need > kCmemDepth) {
      fail("test run does not fit the coefficient memory");
      return;
    }
    int next = static_cast<int>(rng_() % (kCmemDepth - need + 1));
    for (Batch& b : batches) {
      b.addr = next;
      next += kRecWords;
    }
    for (Batch& b : batches) {
      if (b.kind != mtr::KIND_ADMM) continue;
      b.side_addr = next;
      next += kSideWords;
      mtr::Header h = mtr::header_unpack(sizes(), b.served.words[0]);
      h.slot = b.side_addr;
      b.served.words[0] = mtr::header_pack(sizes(), h);
      b.rec.words[0] = b.served.words[0];
    }
    for (const Batch& b : batches) {
      for (int w = 0; w < kRecWords; ++w) memory_[b.addr + w] = b.served.words[w];
      for (int w = 0; w < static_cast<int>(b.served.side.size()); ++w) memory_[b.side_addr + w] = b.served.side[w];
      if (b.fault_word >= 0) faults_.insert(b.read_addrs()[b.fault_word]);
    }
  }

  void drive_operands() {
    mtr::Bits antenna = mtr::pack_cvec16(random_vec(kAnt, false));
    mtr::Bits layer = mtr::pack_cvec16(random_vec(kLay, false));
    std::vector<mtr::CVec> junk_u;
    for (int t = 0; t < kTiles; ++t) junk_u.push_back(random_vec(kLay, false));
    mtr::Bits u = mtr::tile_vector_bits(sizes(), junk_u);
    if (!operands_.empty() && operands_.front().first == cycle_) {
      const Operand& op = operands_.front().second;
      if (op.port == kOperandAntenna) antenna = op.bits;
      if (op.port == kOperandLayer) layer = op.bits;
      if (op.port == kOperandU) u = op.bits;
      operands_.pop_front();
    }
    put_bits(top_->io_ap_vec, antenna);
    put_bits(top_->io_ap_lvec, layer);
    put_bits(top_->adm_ap_u, u);
  }

  void check_outputs() {
    // The demapper is busy in the next cycle exactly when an MMSE result is due then.
    bool busy = false;
    for (const Expect& e : dm_)
      if (e.cycle == cycle_ + 1) busy = ((e.meta >> kOpmPathLsb) & 3) == kPathMmse;
    if (static_cast<bool>(top_->ap_dm_busy_next) != busy) fail("ap_dm_busy_next");

    if (top_->ap_dm_valid) {
      const Expect e = pop(dm_, "ap_dm_valid");
      if (static_cast<int>(top_->ap_dm_meta) != e.meta) fail("ap_dm_meta not carried");
      compare(get_bits(top_->ap_dm_x, 32 * kLay), e.data, "ap_dm_x layer");
    } else if (!dm_.empty() && dm_.front().cycle <= cycle_) {
      fail("ap_dm_valid missing");
      dm_.pop_front();
    }
    if (top_->ap_dl_valid) {
      const Expect e = pop(dl_, "ap_dl_valid");
      if (static_cast<int>(top_->ap_dl_meta) != e.meta) fail("ap_dl_meta not carried");
      if (static_cast<bool>(top_->ap_dl_job_start) != e.job_start) fail("ap_dl_job_start");
      dl_job_starts += e.job_start;
      compare(get_bits(top_->ap_dl_y, 32 * kAnt), e.data, "ap_dl_y antenna");
    } else if (top_->ap_dl_job_start) {
      fail("ap_dl_job_start without a vector");
    } else if (!dl_.empty() && dl_.front().cycle <= cycle_) {
      fail("ap_dl_valid missing");
      dl_.pop_front();
    }
    if (top_->ap_adm_valid) {
      const Expect e = pop(adm_, "ap_adm_valid");
      if (static_cast<int>(top_->ap_adm_tag) != e.tag) fail("ap_adm_tag not carried");
      compare(get_bits(top_->ap_adm_x, 32 * kAnt), e.data, "ap_adm_x entry");
    } else if (!adm_.empty() && adm_.front().cycle <= cycle_) {
      fail("ap_adm_valid missing");
      adm_.pop_front();
    }
  }

  Expect pop(std::deque<Expect>& queue, const char* what) {
    if (queue.empty()) {
      fail(std::string(what) + " without an op");
      return Expect{cycle_, 0, 0, mtr::Bits(1)};
    }
    const Expect e = queue.front();
    queue.pop_front();
    if (e.cycle != cycle_) fail(std::string(what) + " latency");
    ++outputs_;
    return e;
  }

  void compare(const mtr::Bits& got, const mtr::Bits& want, const char* what) {
    if (got.width != want.width) {
      fail(std::string(what) + " width");
      return;
    }
    for (int i = 0; i < got.width; i += 32) {
      const uint64_t g = got.get(i, 32);
      const uint64_t w = want.get(i, 32);
      if (g == w) continue;
      char text[160];
      std::snprintf(text, sizeof text, "%s %d got (%d, %d) expected (%d, %d)", what, i / 32,
                    static_cast<int16_t>(g & 0xFFFF), static_cast<int16_t>(g >> 16),
                    static_cast<int16_t>(w & 0xFFFF), static_cast<int16_t>(w >> 16));
      fail(text);
    }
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
  std::unique_ptr<Vmtr_apply> top_;
  uint64_t cycle_ = 0;
  std::map<int, mtr::Bits> memory_;
  std::set<int> faults_;
  std::deque<Expect> dm_;
  std::deque<Expect> dl_;
  std::deque<Expect> adm_;
  std::deque<std::pair<uint64_t, Operand>> operands_;
  std::deque<std::pair<uint64_t, int>> reads_;
  int headers_ = 0;
  uint64_t outputs_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }
  Verilated::commandArgs(argc, argv);
  std::printf("mtr_apply ANT=%d LAY=%d seed=%" PRIu64 "\n", kAnt, kLay, seed);

  Bench bench(seed);
  bench.reset();
  Options plain;

  // Long batches, back to back: the prefetch hides under each batch.
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 6; ++i) batches.push_back(bench.make_batch(kPathMmse, 48, 0, false, false));
    const uint64_t before = bench.cycle();
    bench.run(batches, plain);
    const uint64_t cycles = bench.cycle() - before;
    std::printf("throughput: %d vectors in %" PRIu64 " cycles\n", 6 * 48, cycles);
    // the first prefetch and the drain of the last op are the only cycles without an op
    if (cycles > 6 * 48 + kRecWords + 3 + kLatency + 4) bench.fail("batches of 48 did not run at one vector per cycle");
  }

  // Short and mixed batches, where the prefetch sets the pace, with faulted words.
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 10; ++i) batches.push_back(bench.make_batch(kPathMmse, 1 + (i * 7) % 30, 0, i % 7 == 5, false));
    bench.run(batches, plain);
  }

  // Downlink batches between uplink batches, one vector per cycle across the change of path.
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 8; ++i) {
      const int path = (i % 3 == 1) ? kPathMmse : kPathDl;
      batches.push_back(bench.make_batch(path, 12 + (i * 5) % 37, 0, i == 4, false));
    }
    bench.run(batches, plain);
  }

  // ADMM batches whose tile ops alternate cycle by cycle with the full ops of later batches.
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 12; ++i) {
      const int pick = i % 4;
      const int path = pick == 0 || pick == 2 ? kPathAdmm : pick == 1 ? kPathMmse : kPathDl;
      const int tile_ops = path == kPathAdmm ? 1 + (i * 11) % 24 : 0;
      batches.push_back(bench.make_batch(path, 4 + (i * 13) % 45, tile_ops, i == 6 || i == 8, false));
    }
    Options mixed;
    mixed.tile_percent = 50;
    bench.run(batches, mixed);
  }

  // Drops: an ADMM record and its side slot, and an MMSE record while a side slot waits for its
  // first tile op.
  {
    std::vector<Batch> batches;
    batches.push_back(bench.make_batch(kPathMmse, 5, 0, false, false));
    batches.push_back(bench.make_drop(kPathAdmm));
    batches.push_back(bench.make_batch(kPathAdmm, 6, 20, false, false));
    batches.push_back(bench.make_drop(kPathMmse));
    batches.push_back(bench.make_batch(kPathDl, 7, 0, false, false));
    // the dropped record's job start stays out of the next batch
    batches[3].job_start = true;
    batches[4].job_start = false;
    batches.push_back(bench.make_batch(kPathAdmm, 3, 5, false, false));
    Options rare;
    rare.tile_percent = 10;
    bench.run(batches, rare);
  }

  // Two ADMM records loaded before the older batch's first tile op, tile ops that take the sets in
  // load order, a drop of the newer record while the older set waits for its tile op, and a batch
  // cancelled before its first tile op. With one tile shadow set the second record cannot load.
  {
    std::vector<Batch> batches;
    batches.push_back(bench.make_batch(kPathAdmm, 8, 6, false, false));
    batches.push_back(bench.make_batch(kPathAdmm, 10, 9, false, false));
    batches.push_back(bench.make_batch(kPathMmse, 5, 0, false, false));
    batches.push_back(bench.make_drop(kPathAdmm));
    batches.push_back(bench.make_batch(kPathAdmm, 7, 4, false, false));
    batches.push_back(bench.make_dummy(3));
    batches.push_back(bench.make_batch(kPathAdmm, 6, 5, false, false));
    batches.push_back(bench.make_batch(kPathDl, 4, 0, false, false));
    batches.push_back(bench.make_batch(kPathAdmm, 12, 3, false, false));
    Options wait;
    wait.tile_wait = true;
    wait.tile_percent = 30;
    const TileStats stats = bench.run(batches, wait);
    std::printf("tile sets: at most %d loaded, %d drops of the newer record, %d dummy first tile ops\n",
                stats.most_loaded, stats.newer_drops, stats.dummies);
    if (stats.most_loaded != 2) bench.fail("two tile shadow sets were never loaded at once");
    if (stats.newer_drops != 1) bench.fail("the newer ADMM record was not dropped beside a waiting tile set");
    if (stats.dummies != 1) bench.fail("the dummy first tile op did not run");
  }

  // Full-scale samples and coefficients with small shifts saturate on every path.
  {
    std::vector<Batch> batches;
    batches.push_back(bench.make_batch(kPathMmse, 12, 0, false, true));
    batches.push_back(bench.make_batch(kPathDl, 12, 0, false, true));
    batches.push_back(bench.make_batch(kPathAdmm, 12, 12, false, true));
    batches.push_back(bench.make_batch(kPathDl, 12, 0, false, true));
    Options mixed;
    mixed.tile_percent = 50;
    bench.run(batches, mixed);
  }

  std::printf("%" PRIu64 " DL job starts\n", bench.dl_job_starts);
  if (bench.dl_job_starts == 0) bench.fail("no DL job start was checked");

  if (bench.failures == 0) {
    std::printf("PASS mtr_apply %" PRIu64 " results checked\n", bench.outputs());
    return 0;
  }
  std::printf("FAIL mtr_apply %d mismatches\n", bench.failures);
  return 1;
}
