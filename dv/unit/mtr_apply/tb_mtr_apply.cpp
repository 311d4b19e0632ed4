// Random records and vectors through mtr_apply, checked bit-exact against an independent
// computation and the reference model, with back-to-back batches and a cycle count.

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmtr_apply.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = 4;
constexpr int kLatency = 9;
constexpr int kCmemW = 64 * kLay;
constexpr int kRecCWords = 3 * kAnt / 8;
constexpr int kRecWords = kRecCWords + 1;
constexpr int kOpmFirst = 13;
constexpr int kOpmLastB = 14;
constexpr int kOpmLayLsb = 8;
constexpr uint64_t kWatchdog = 200000;
constexpr int kFaultWord = 3;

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
int64_t get_field(const W& wide, int lsb, int width, bool sign) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    const int pos = lsb + i;
    v |= static_cast<uint64_t>((wide[pos / 32] >> (pos % 32)) & 1u) << i;
  }
  if (sign && ((v >> (width - 1)) & 1u)) v |= ~0ull << width;
  return static_cast<int64_t>(v);
}

// One batch: its record, cmem address, tenant and vectors.
struct Batch {
  mtr::Record served;  // as stored in cmem
  mtr::Record rec;     // as read, a faulted word zero
  mtr::CMat coef;
  int shift = 0;
  int addr = 0;
  int tenant = 0;
  int layers = kLay;
  bool fault = false;
  std::vector<mtr::CVec> vecs;
};

struct Expect {
  uint64_t cycle = 0;
  int meta = 0;
  mtr::CVec x;
};

// Independent computation of one op from the specification.
mtr::CVec expected_x(const Batch& b, const mtr::CVec& y) {
  mtr::CVec x(kLay);
  for (int k = 0; k < kLay; ++k) {
    if (k >= b.layers) continue;
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    for (int a = 0; a < kAnt; ++a) {
      const mtr::CInt& w = b.coef[static_cast<size_t>(k) * kAnt + a];
      acc_re += w.re * y[a].re - w.im * y[a].im;
      acc_im += w.re * y[a].im + w.im * y[a].re;
    }
    auto scale = [&](int64_t acc) {
      int64_t v = acc;
      if (b.shift > 0) {
        // exact for every shift up to 63 because |acc| < 2^35
        const __int128 wide = static_cast<__int128>(acc) + (static_cast<__int128>(1) << (b.shift - 1));
        v = static_cast<int64_t>(wide >> b.shift);
      }
      return std::max<int64_t>(-32768, std::min<int64_t>(32767, v));
    };
    x[k].re = scale(acc_re);
    x[k].im = scale(acc_im);
  }
  return x;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmtr_apply>(ctx_.get());
  }

  int failures = 0;

  void fail(const std::string& what) {
    if (failures < 20) std::printf("FAIL %s (cycle %" PRIu64 ")\n", what.c_str(), cycle_);
    ++failures;
  }

  void reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->sch_ap_pf_valid = 0;
    top_->sch_ap_pf_drop = 0;
    top_->sch_ap_op_valid = 0;
    top_->cm_ap_rd_valid = 0;
    top_->sch_ap_pf_aslot = 0;
    top_->adm_ap_tile_valid = 0;
    top_->adm_ap_tile_first = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) edge();
    top_->rst_n = 1;
    top_->eval();
    edge();
  }

  Batch make_batch(int index, int nvec, bool saturating) {
    Batch b;
    b.addr = (index * kRecWords * 3 + 7) % (8 * kAnt * kLay - kRecWords);
    b.tenant = static_cast<int>(rng_() % kTen);
    b.layers = 1 + static_cast<int>(rng_() % kLay);
    b.fault = (index % 7) == 5;

    mtr::Header h;
    h.kind = 0;
    h.layers = b.layers;
    const int pick = static_cast<int>(rng_() % 10);
    h.shift = pick < 6 ? 16 + static_cast<int>(rng_() % 8) : static_cast<int>(rng_() % 64);
    if (saturating) h.shift = static_cast<int>(rng_() % 12);
    h.vexp = -5;
    h.mu.assign(kLay, 0);
    h.v.assign(kLay, 0);
    for (int k = 0; k < kLay; ++k) {
      h.mu[k] = static_cast<int>(rng_() & 0xFFFF);
      h.v[k] = static_cast<int>(rng_() & 0xFFFF);
    }
    b.shift = h.shift;
    b.coef.resize(static_cast<size_t>(kLay) * kAnt);
    for (auto& c : b.coef) {
      c.re = static_cast<int64_t>(rng_() % 4096) - 2048;
      c.im = static_cast<int64_t>(rng_() % 4096) - 2048;
    }
    if (saturating) {
      for (auto& c : b.coef) {
        c.re = (rng_() & 1) ? 2047 : -2048;
        c.im = (rng_() & 1) ? 2047 : -2048;
      }
    }
    b.served = mtr::record_pack(sizes(), h, b.coef);
    b.rec = b.served;
    if (b.fault) {
      b.rec.words[kFaultWord] = mtr::Bits(kCmemW);
      b.coef = mtr::record_coefs(sizes(), b.rec);
    }
    for (int v = 0; v < nvec; ++v) {
      mtr::CVec y(kAnt);
      for (auto& s : y) {
        if (saturating) {
          s.re = (rng_() & 1) ? 32767 : -32768;
          s.im = (rng_() & 1) ? 32767 : -32768;
        } else {
          s.re = static_cast<int64_t>(rng_() % 65536) - 32768;
          s.im = static_cast<int64_t>(rng_() % 65536) - 32768;
        }
      }
      b.vecs.push_back(y);
    }
    return b;
  }

  // Runs the batches in order with the prefetch of the next one as soon as the shadow set is free.
  void run(const std::vector<Batch>& batches) {
    size_t pf_next = 0;    // next batch to prefetch
    size_t op_batch = 0;   // batch whose ops issue
    size_t op_index = 0;
    size_t loaded = 0;     // prefetches completed
    int pf_active = -1;
    uint64_t ops_issued = 0;
    uint64_t first_issue = 0;
    uint64_t last_issue = 0;
    uint64_t idle_between = 0;
    const uint64_t start = cycle_;

    while (op_batch < batches.size() || !expect_.empty() || !vec_pipe_.empty()) {
      if (cycle_ - start > kWatchdog) {
        fail("watchdog, the array stopped making progress");
        return;
      }

      // PREFETCH
      top_->sch_ap_pf_valid = 0;
      if (pf_next < batches.size() && pf_active < 0 && top_->ap_sch_pf_ready) {
        top_->sch_ap_pf_valid = 1;
        top_->sch_ap_pf_tenant = batches[pf_next].tenant;
        top_->sch_ap_pf_addr = batches[pf_next].addr;
        pf_active = static_cast<int>(pf_next);
        ++pf_next;
      }

      // OPS, the first op of a batch only after its prefetch is done
      top_->sch_ap_op_valid = 0;
      if (op_batch < batches.size() && loaded > op_batch) {
        const Batch& b = batches[op_batch];
        int meta = (b.tenant & 3) | ((b.layers & 31) << kOpmLayLsb) | ((op_index & 3) << 2);
        if (op_index == 0) meta |= 1 << kOpmFirst;
        if (op_index + 1 == b.vecs.size()) meta |= 1 << kOpmLastB;
        top_->sch_ap_op_valid = 1;
        top_->sch_ap_op_meta = meta;
        Expect e;
        e.cycle = cycle_ + kLatency;
        e.meta = meta;
        e.x = expected_x(b, b.vecs[op_index]);
        if ((op_index % 5) == 0) {
          const mtr::CVec m = mtr::apply(sizes(), b.rec, b.vecs[op_index], b.layers);
          if (m != e.x) fail("independent result differs from mtr::apply");
        }
        expect_.push_back(e);
        vec_pipe_.push_back({cycle_ + 2, b.vecs[op_index]});
        if (ops_issued == 0) first_issue = cycle_;
        if (ops_issued > 0 && cycle_ != last_issue + 1 && op_index != 0) ++idle_between;
        last_issue = cycle_;
        ++ops_issued;
        if (++op_index == b.vecs.size()) {
          op_index = 0;
          ++op_batch;
        }
      }

      // VECTOR TWO CYCLES AFTER ITS OP
      if (!vec_pipe_.empty() && vec_pipe_.front().first == cycle_) {
        put_bits(top_->io_ap_vec, mtr::pack_cvec16(vec_pipe_.front().second));
        vec_pipe_.pop_front();
      } else {
        mtr::CVec junk(kAnt);
        for (auto& s : junk) s = {static_cast<int64_t>(rng_() % 65536) - 32768, 0};
        put_bits(top_->io_ap_vec, mtr::pack_cvec16(junk));
      }

      // CMEM ANSWER TWO CYCLES AFTER THE READ
      top_->cm_ap_rd_valid = 0;
      top_->cm_ap_rd_fault = 0;
      if (!reads_.empty() && reads_.front().cycle + 2 == cycle_) {
        const Read r = reads_.front();
        reads_.pop_front();
        top_->cm_ap_rd_valid = 1;
        const Batch& b = batches[r.batch];
        mtr::Bits word = b.served.words[r.word];
        const bool fault = b.fault && r.word == kFaultWord;
        if (fault) word = mtr::Bits(kCmemW);
        top_->cm_ap_rd_fault = fault;
        put_bits(top_->cm_ap_rd_data, word);
      }

      top_->eval();

      // SAMPLE BEFORE THE EDGE
      if (top_->ap_cm_rd_valid) {
        if (pf_active < 0 && reads_.empty()) fail("cmem read outside a prefetch");
        const int batch = pf_active >= 0 ? pf_active : static_cast<int>(pf_next) - 1;
        const int word = static_cast<int>(top_->ap_cm_rd_addr) - batches[batch].addr;
        if (word < 0 || word >= kRecWords) fail("cmem read address outside the record");
        if (static_cast<int>(top_->ap_cm_rd_tenant) != batches[batch].tenant) fail("cmem read tenant");
        reads_.push_back({cycle_, batch, std::max(0, std::min(word, kRecWords - 1))});
      }
      if (top_->ap_dm_hdr_valid) {
        const int batch = static_cast<int>(pf_next) - 1;
        mtr::Bits got(kCmemW);
        for (int i = 0; i < kCmemW; i += 32) got.set(i, 32, static_cast<uint64_t>(get_field(top_->ap_dm_hdr, i, 32, false)));
        if (got != batches[batch].rec.words[0]) fail("forwarded header differs from word 0");
        if (static_cast<int>(top_->ap_dm_hdr_tenant) != batches[batch].tenant) fail("header tenant");
        ++headers_;
      }
      if (top_->ap_sch_pf_done) {
        if (pf_active < 0) {
          fail("prefetch done without a prefetch");
        } else {
          if (static_cast<bool>(top_->ap_sch_pf_fault) != batches[pf_active].fault) fail("prefetch fault flag");
          ++loaded;
          pf_active = -1;
        }
      }
      if (top_->ap_dm_valid) check_output();

      edge();
    }

    const uint64_t span = last_issue - first_issue + 1;
    std::printf("ops %" PRIu64 " issued over %" PRIu64 " cycles, %" PRIu64
                " gaps inside batches, %d headers\n",
                ops_issued, span, idle_between, headers_);
    if (idle_between != 0) fail("ops of one batch did not issue back to back");
    if (headers_ != static_cast<int>(batches.size())) fail("header count");
    outputs_total_ += outputs_;
    outputs_ = 0;
    headers_ = 0;
  }

  uint64_t outputs() const { return outputs_total_; }
  uint64_t cycle() const { return cycle_; }

 private:
  struct Read {
    uint64_t cycle;
    int batch;
    int word;
  };

  void check_output() {
    if (expect_.empty()) {
      fail("output without an op");
      return;
    }
    const Expect e = expect_.front();
    expect_.pop_front();
    if (e.cycle != cycle_) fail("output latency");
    if (static_cast<int>(top_->ap_dm_meta) != e.meta) fail("op record not carried");
    for (int k = 0; k < kLay; ++k) {
      const int64_t re = get_field(top_->ap_dm_x, 32 * k, 16, true);
      const int64_t im = get_field(top_->ap_dm_x, 32 * k + 16, 16, true);
      if (re != e.x[k].re || im != e.x[k].im) {
        char text[160];
        std::snprintf(text, sizeof text, "layer %d got (%" PRId64 ", %" PRId64 ") expected (%" PRId64 ", %" PRId64 ")",
                      k, re, im, e.x[k].re, e.x[k].im);
        fail(text);
      }
    }
    ++outputs_;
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
  std::deque<Expect> expect_;
  std::deque<std::pair<uint64_t, mtr::CVec>> vec_pipe_;
  std::deque<Read> reads_;
  int headers_ = 0;
  uint64_t outputs_ = 0;
  uint64_t outputs_total_ = 0;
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

  // Long batches, back to back: the prefetch hides under each batch.
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 6; ++i) batches.push_back(bench.make_batch(i, 48, false));
    const uint64_t before = bench.cycle();
    bench.run(batches);
    const uint64_t cycles = bench.cycle() - before;
    std::printf("throughput: %d vectors in %" PRIu64 " cycles\n", 6 * 48, cycles);
    // the first prefetch and the drain of the last op are the only cycles without an op
    if (cycles > 6 * 48 + kRecWords + 3 + kLatency + 4) bench.fail("batches of 48 did not run at one vector per cycle");
  }

  // Short and mixed batches, where the prefetch sets the pace.
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 10; ++i) batches.push_back(bench.make_batch(10 + i, 1 + (i * 7) % 30, false));
    bench.run(batches);
  }

  // Full-scale samples and coefficients with small shifts saturate.
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 3; ++i) batches.push_back(bench.make_batch(30 + i, 12, true));
    bench.run(batches);
  }

  if (bench.failures == 0) {
    std::printf("PASS mtr_apply %" PRIu64 " vectors checked\n", bench.outputs());
    return 0;
  }
  std::printf("FAIL mtr_apply %d mismatches\n", bench.failures);
  return 1;
}
