// Headers and layer vectors through mtr_demap: TS 38.211 labels of exact constellation points,
// full-scale and saturating inputs, random batches bit-exact against the reference model, and
// one LLR scale per job, sampled at the header that carries the scheduler's job start. DL headers
// between UL batches, faulted or not, leave the scale and the parameter sets alone.

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmtr_demap.h"
#include "verilated.h"
#include "../../model/mtr_model.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = 4;
constexpr int kLatency = 9;
constexpr int kCmemW = 64 * kLay;
constexpr int kLlrVecW = kLay * 8 * 6;
constexpr int kOpmModLsb = 6;
constexpr int kOpmLayLsb = 8;
constexpr int kOpmFirst = 13;
constexpr int kOpmLastB = 14;
constexpr int kOpmPathLsb = 16;
constexpr int kOpmAslot = 18;
constexpr int kPathMmse = 0;
constexpr int kPathAdmm = 1;
constexpr int kIssueToDemap = 9;  // op issue to ap_dm_valid
constexpr int kSlots = kTen * 2;  // ADMM parameter sets, one per tenant and batch slot
constexpr uint64_t kWatchdog = 100000;

// Cycles from a header to the first op of its batch, and from one first op to the next, that the
// apply array guarantees (prefetch of 25 words, swap two cycles after the op issue).
constexpr int kHeaderToFirst = 33;
constexpr int kFirstToFirst = 29;
constexpr int kHeaderBeforeFirst = 4;  // next header this many cycles before the previous first op

mtr::Sizes sizes() { return mtr::Sizes{kAnt, kLay, kTen}; }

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

int64_t llr_at(const mtr::Bits& b, int j) { return b.get_signed(6 * j, 6); }

struct Batch {
  std::string label;
  mtr::Header hdr;
  int tenant = 0;
  int mod = 0;
  int layers = kLay;
  bool admm = false;  // header of kind ADMM, ops arrive on adm_dm_*
  int aslot = 0;
  int jid = 0;
  int job = 0;              // serial number of the job, never repeats
  bool job_start = true;    // first batch of its job, ap_dm_hdr_job_start
  bool last_of_job = true;  // the batch holds the last vector of its job
  bool dropped = false;     // MMSE record abandoned with sch_ap_pf_drop, no ops
  bool ul = true;           // batch of an UL job, ap_dm_hdr_ul
  int commit = -1;          // committed scale of the tenant from the header's cycle on
  std::vector<mtr::CVec> xs;
  std::vector<std::vector<unsigned>> labels;  // per op and layer, empty when not a label test
};

struct Expect {
  uint64_t cycle = 0;
  int scale = 0;
  mtr::CVec x;
  std::vector<mtr::DemapLayer> params;
  int meta = 0;
  mtr::Bits llr;
  const Batch* batch = nullptr;
  int op = 0;
};

mtr::Header base_header() {
  mtr::Header h;
  h.layers = kLay;
  h.mu.assign(kLay, 0);
  h.v.assign(kLay, 0);
  return h;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vmtr_demap>(ctx_.get());
    for (int t = 0; t < kTen; ++t) scale_[t] = 0x0100;
  }

  int failures = 0;
  int label_checks = 0;
  uint64_t sampled_headers = 0;
  uint64_t held_headers = 0;
  uint64_t held_changes = 0;  // held headers whose tenant's committed scale had changed
  uint64_t early_starts = 0;  // job starts before the previous job's last op, committed scale changed
  uint64_t dropped_holds = 0;  // headers that keep the scale of a dropped header of their job
  uint64_t repeated_ids = 0;   // job starts with the job id of the tenant's previous job, new scale
  uint64_t dl_headers = 0;
  uint64_t dl_holds = 0;  // UL headers after a DL header of their tenant that kept a changed scale
  int saturated = 0;
  uint64_t checked = 0;
  uint64_t admm_ops = 0;

  void fail(const std::string& what) {
    if (failures < 20) std::printf("FAIL %s (cycle %" PRIu64 ")\n", what.c_str(), cycle_);
    ++failures;
  }

  std::mt19937_64& rng() { return rng_; }

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->ap_dm_hdr_valid = 0;
    top_->sch_ap_pf_drop = 0;
    top_->ap_dm_valid = 0;
    top_->adm_dm_valid = 0;
    drive_scales();
    top_->eval();
    for (int i = 0; i < 4; ++i) edge();
    scale_model_ = mtr::DemapScale(sizes());
    for (int t = 0; t < kTen; ++t) {
      ever_header_[t] = false;
      open_[t] = false;
      dropped_job_[t] = -1;
      dl_since_[t] = false;
    }
    top_->rst_n = 1;
    top_->eval();
    edge();
  }

  // Exact constellation points of every label at high SINR, mu = mu_value.
  Batch label_batch(int mod, int mu_value, double amplitude) {
    Batch b;
    b.label = "labels";
    b.mod = mod;
    b.hdr = base_header();
    b.hdr.vexp = -20;
    for (int k = 0; k < kLay; ++k) {
      b.hdr.mu[k] = mu_value;
      b.hdr.v[k] = 0x8000;  // 2^-21, below the floor
    }
    b.tenant = static_cast<int>(rng_() % kTen);
    const unsigned count = 1u << mtr::mod_bits(mod);
    for (unsigned first = 0; first < count; first += kLay) {
      mtr::CVec x(kLay);
      std::vector<unsigned> labels(kLay);
      for (int k = 0; k < kLay; ++k) {
        const unsigned label = (first + k) % count;
        const mtr::CDouble s = mtr::qam_point(mod, label) * amplitude * (mu_value / 32768.0);
        x[k].re = std::llround(s.real() * 4096.0);
        x[k].im = std::llround(s.imag() * 4096.0);
        labels[k] = label;
      }
      b.xs.push_back(x);
      b.labels.push_back(labels);
    }
    return b;
  }

  // Full-scale x on 256-QAM: every point lies beyond the corner, so the label is the corner's.
  Batch full_scale_batch() {
    Batch b;
    b.label = "full scale";
    b.mod = mtr::MOD_QAM256;
    b.hdr = base_header();
    b.hdr.vexp = -8;
    for (int k = 0; k < kLay; ++k) {
      b.hdr.mu[k] = 32768;
      b.hdr.v[k] = 0x4000;
    }
    const int64_t rails[4][2] = {{32767, 32767}, {-32768, 32767}, {32767, -32768}, {-32768, -32768}};
    for (int op = 0; op < 4; ++op) {
      mtr::CVec x(kLay);
      std::vector<unsigned> labels(kLay);
      for (int k = 0; k < kLay; ++k) {
        const auto& r = rails[(op + k) % 4];
        x[k].re = r[0];
        x[k].im = r[1];
        // corner level 15 has b2 = b4 = b6 = 1 on both parts
        labels[k] = (r[0] < 0 ? 1u : 0u) | (r[1] < 0 ? 2u : 0u) | 0xFCu;
      }
      b.xs.push_back(x);
      b.labels.push_back(labels);
    }
    return b;
  }

  Batch random_batch(int nvec) {
    Batch b;
    b.label = "random";
    b.mod = static_cast<int>(rng_() % 4);
    b.layers = 1 + static_cast<int>(rng_() % kLay);
    b.tenant = static_cast<int>(rng_() % kTen);
    b.hdr = base_header();
    b.hdr.layers = b.layers;
    b.hdr.shift = static_cast<int>(rng_() % 64);
    b.hdr.vexp = static_cast<int>(rng_() % 48) - 36;
    if (rng_() % 8 == 0) b.hdr.vexp = static_cast<int>(rng_() % 256) - 128;
    for (int k = 0; k < kLay; ++k) {
      const int pick = static_cast<int>(rng_() % 16);
      b.hdr.mu[k] = pick == 0 ? 0 : pick == 1 ? static_cast<int>(rng_() % 16) : static_cast<int>(rng_() & 0xFFFF);
      b.hdr.v[k] = pick == 2 ? 0 : pick == 3 ? static_cast<int>(rng_() % 8) : static_cast<int>(rng_() & 0xFFFF);
    }
    if (rng_() % 3 == 0) make_admm(b);
    for (int v = 0; v < nvec; ++v) {
      mtr::CVec x(kLay);
      for (auto& s : x) {
        const int64_t range = (rng_() % 4 == 0) ? 65536 : 8192;
        s.re = static_cast<int64_t>(rng_() % range) - range / 2;
        s.im = static_cast<int64_t>(rng_() % range) - range / 2;
      }
      b.xs.push_back(x);
    }
    return b;
  }

  // ADMM batches rotate over the tenant and slot sets, so a set is rewritten only long after its
  // last op, as the slot rule of mtr_admm guarantees.
  void make_admm(Batch& b) {
    const int set = admm_batches_++ % kSlots;
    b.label = "admm";
    b.admm = true;
    b.tenant = set / 2;
    b.aslot = set % 2;
    b.hdr.kind = mtr::KIND_ADMM;
    if (rng_() % 2 == 0) {
      for (int k = 0; k < kLay; ++k) b.hdr.mu[k] = k < b.layers ? 32768 : 0;
    }
  }

  // Jobs of a tenant span one or more of its batches, each batch ends its job with even odds. A
  // quarter of the jobs keep the id of the job before, as after fifteen jobs that never reached
  // the demapper.
  void assign_jobs(std::vector<Batch>& batches) {
    for (Batch& b : batches) {
      if (!b.ul) continue;
      b.jid = next_jid_[b.tenant];
      b.last_of_job = rng_() % 2 == 0;
      if (b.last_of_job && rng_() % 4 != 0) next_jid_[b.tenant] = (next_jid_[b.tenant] + 1) % 16;
    }
  }

  // The scheduler's flag: a batch starts a job when the tenant's previous batch ended its job, or
  // when it names another job. The model sees the job by its serial number.
  void mark_starts(std::vector<Batch>& batches) {
    for (Batch& b : batches) {
      if (!b.ul) continue;
      const int t = b.tenant;
      b.job_start = !open_[t] || open_jid_[t] != b.jid;
      if (b.job_start) open_job_[t] = ++job_serial_;
      b.job = open_job_[t];
      open_[t] = !b.last_of_job;
      open_jid_[t] = b.jid;
    }
  }

  Batch mmse_batch(int tenant, int jid, int nvec, bool last_of_job, int commit) {
    Batch b = random_batch(nvec);
    b.label = "job";
    b.tenant = tenant;
    b.jid = jid;
    b.last_of_job = last_of_job;
    b.commit = commit;
    b.admm = false;
    b.aslot = 0;
    b.hdr.kind = mtr::KIND_MMSE;
    return b;
  }

  // MMSE record whose header arrives and is then dropped, so it has no ops.
  Batch dropped_batch(int tenant, int jid, bool last_of_job, int commit) {
    Batch b = mmse_batch(tenant, jid, 1, last_of_job, commit);
    b.label = "dropped";
    b.dropped = true;
    b.xs.clear();
    return b;
  }

  // DL record of a tenant. A faulted one reads as all zero (kind MMSE) and is dropped. Otherwise
  // its header has random fields and any kind, and its ops take the DL path past the demapper.
  Batch dl_batch(int tenant, bool faulted, int commit) {
    Batch b;
    b.label = "dl";
    b.ul = false;
    b.tenant = tenant;
    b.commit = commit;
    b.job_start = faulted || rng_() % 2 == 0;
    b.dropped = faulted;
    b.hdr = base_header();
    if (!faulted) {
      b.hdr.kind = static_cast<int>(rng_() % 4);
      b.hdr.shift = static_cast<int>(rng_() % 64);
      b.hdr.vexp = static_cast<int>(rng_() % 48) - 36;
      b.aslot = static_cast<int>(rng_() % 2);
      for (int k = 0; k < kLay; ++k) {
        b.hdr.mu[k] = static_cast<int>(rng_() & 0xFFFF);
        b.hdr.v[k] = static_cast<int>(rng_() & 0xFFFF);
      }
    }
    return b;
  }

  void run(std::vector<Batch> batches, bool assign = true) {
    if (assign) assign_jobs(batches);
    mark_starts(batches);
    // TIMELINE
    std::map<uint64_t, int> headers;                  // cycle -> batch
    std::map<uint64_t, std::pair<int, int>> ops;      // cycle -> batch, op
    std::map<uint64_t, int> drops;                    // cycle -> batch
    std::vector<uint64_t> last_issue(batches.size(), ~uint64_t(0));  // last op of the job
    uint64_t header = cycle_ + 3;
    uint64_t first = 0;
    uint64_t prev_first = 0;
    uint64_t prev_end = 0;
    for (size_t i = 0; i < batches.size(); ++i) {
      headers[header] = static_cast<int>(i);
      if (!batches[i].ul) {
        // the DL batch's ops, if any, go past the demapper
        if (batches[i].dropped) drops[header + kHeaderToFirst - 1] = static_cast<int>(i);
        header += kHeaderToFirst;
        continue;
      }
      if (batches[i].dropped) {
        // the next header follows once the dropped record's parameters are abandoned
        if (batches[i].last_of_job) last_issue[i] = header;
        drops[header + kHeaderToFirst - 1] = static_cast<int>(i);
        header += kHeaderToFirst;
        continue;
      }
      first = header + kHeaderToFirst;
      if (i > 0) first = std::max({first, prev_first + kFirstToFirst, prev_end});
      const int gap = (rng_() % 4 == 0) ? 1 + static_cast<int>(rng_() % 3) : 0;
      uint64_t at = first;
      for (size_t op = 0; op < batches[i].xs.size(); ++op) {
        ops[at] = {static_cast<int>(i), static_cast<int>(op)};
        if (batches[i].last_of_job) last_issue[i] = at - kIssueToDemap;
        at += 1 + (op % 5 == 4 ? gap : 0);
      }
      prev_first = first;
      prev_end = at;
      header = first - kHeaderBeforeFirst;
    }
    const uint64_t end = std::max(prev_end + kLatency + 4, header);

    // The job of a batch ends with the last op of the job's last batch.
    std::vector<uint64_t> job_end(batches.size(), ~uint64_t(0));
    for (size_t i = batches.size(); i-- > 0;) {
      if (batches[i].last_of_job) {
        job_end[i] = last_issue[i];
      } else {
        for (size_t j = i + 1; j < batches.size(); ++j) {
          if (batches[j].ul && batches[j].tenant == batches[i].tenant) {
            job_end[i] = job_end[j];
            break;
          }
        }
      }
    }
    std::vector<std::vector<mtr::DemapLayer>> params(batches.size());
    scale_at_header_.assign(batches.size(), 0);
    while (cycle_ < end) {
      if (cycle_ > kWatchdog) {
        fail("watchdog");
        return;
      }

      // LLR SCALES CHANGE NOW AND THEN, A HEADER TAKES ITS TENANT'S VALUE OF THAT CYCLE
      if (rng_() % 50 == 0) {
        const int t = static_cast<int>(rng_() % kTen);
        const int pick = static_cast<int>(rng_() % 6);
        scale_[t] = pick == 0 ? 0 : pick == 1 ? 0xFFFF : pick == 2 ? 0x0100 : static_cast<uint16_t>(rng_() & 0x0FFF);
        if (fixed_scale_) scale_[t] = 0x0100;
        drive_scales();
      }

      top_->ap_dm_hdr_valid = 0;
      top_->sch_ap_pf_drop = drops.count(cycle_) ? 1 : 0;
      auto h = headers.find(cycle_);
      if (h != headers.end() && batches[h->second].commit >= 0) {
        scale_[batches[h->second].tenant] = static_cast<uint16_t>(batches[h->second].commit);
        drive_scales();
      }
      if (h == headers.end()) {
        mtr::Bits junk(kCmemW);
        for (int i = 0; i < kCmemW; i += 32) junk.set(i, 32, rng_());
        put_bits(top_->ap_dm_hdr, junk);
        top_->ap_dm_hdr_ul = rng_() % 2;
      } else {
        const Batch& b = batches[h->second];
        top_->ap_dm_hdr_valid = 1;
        top_->ap_dm_hdr_tenant = b.tenant;
        top_->ap_dm_hdr_aslot = b.aslot;
        top_->ap_dm_hdr_job_start = b.job_start;
        top_->ap_dm_hdr_ul = b.ul;
        // a faulted read returns zero words
        put_bits(top_->ap_dm_hdr, b.ul || !b.dropped ? mtr::header_pack(sizes(), b.hdr) : mtr::Bits(kCmemW));
      }
      if (h != headers.end() && !batches[h->second].ul) {
        ++dl_headers;
        dl_since_[batches[h->second].tenant] = true;
      } else if (h != headers.end()) {
        const Batch& b = batches[h->second];
        // Count the job starts that arrive before the previous job of the tenant has issued its
        // last op, with a changed committed scale. Waiting for that op would keep the old scale.
        const int t = b.tenant;
        const bool new_job = ever_header_[t] && b.job_start;
        const uint16_t scale = scale_model_.batch(t, b.job_start, scale_[t]);
        if (b.job_start) {
          ++sampled_headers;
          if (new_job && prev_job_end_[t] >= cycle_ && scale != held_[t]) ++early_starts;
          if (new_job && last_jid_[t] == b.jid && scale != held_[t]) ++repeated_ids;
        } else {
          ++held_headers;
          if (scale_[t] != held_[t]) ++held_changes;
          if (dropped_job_[t] == b.job && scale_[t] != held_[t]) ++dropped_holds;
          if (dl_since_[t] && scale_[t] != held_[t]) ++dl_holds;
        }
        dl_since_[t] = false;
        dropped_job_[t] = b.dropped ? b.job : -1;
        held_[t] = scale;
        ever_header_[t] = true;
        last_jid_[t] = b.jid;
        prev_job_end_[t] = job_end[h->second];
        params[h->second] = mtr::demap_params(sizes(), b.hdr, scale);
        scale_at_header_[h->second] = scale;
      }

      top_->ap_dm_valid = 0;
      top_->adm_dm_valid = 0;
      auto o = ops.find(cycle_);
      mtr::CVec array_x(kLay);
      mtr::CVec admm_x(kLay);
      for (auto& s : array_x) s = {static_cast<int64_t>(rng_() % 65536) - 32768, 0};
      for (auto& s : admm_x) s = {static_cast<int64_t>(rng_() % 65536) - 32768, 0};
      const bool admm_op = o != ops.end() && batches[o->second.first].admm;
      if (o == ops.end() || admm_op) {
        // matched-filter results and other paths belong to other units and give no LLRs
        if (rng_() % 3 == 0) {
          top_->ap_dm_valid = 1;
          top_->ap_dm_meta = static_cast<int>(rng_() & 0xFFFF) |
                             ((1 + static_cast<int>(rng_() % 3)) << kOpmPathLsb) |
                             (static_cast<int>(rng_() % 2) << kOpmAslot);
        }
      }
      if (o != ops.end()) {
        const Batch& b = batches[o->second.first];
        const int op = o->second.second;
        int meta = (b.tenant & 3) | (b.mod << kOpmModLsb) | (b.layers << kOpmLayLsb);
        if (op == 0) meta |= 1 << kOpmFirst;
        if (op + 1 == static_cast<int>(b.xs.size())) meta |= 1 << kOpmLastB;
        const mtr::CVec& x = b.xs[op];
        if (b.admm) {
          meta |= (kPathAdmm << kOpmPathLsb) | (b.aslot << kOpmAslot);
          top_->adm_dm_valid = 1;
          top_->adm_dm_meta = meta;
          admm_x = x;
          ++admm_ops;
        } else {
          meta |= kPathMmse << kOpmPathLsb;
          top_->ap_dm_valid = 1;
          top_->ap_dm_meta = meta;
          array_x = x;
        }
        Expect e;
        e.cycle = cycle_ + kLatency;
        e.meta = meta;
        e.llr = mtr::llr_vector_bits(sizes(), mtr::demap_op(params[o->second.first], x, b.mod, b.layers));
        e.batch = &b;
        e.op = op;
        e.scale = scale_at_header_[o->second.first];
        e.x = x;
        e.params = params[o->second.first];
        expect_.push_back(e);
      }
      put_bits(top_->ap_dm_x, mtr::pack_cvec16(array_x));
      put_bits(top_->adm_dm_x, mtr::pack_cvec16(admm_x));

      top_->eval();
      if (top_->dm_io_valid) check_output();
      edge();
    }
    if (!expect_.empty()) fail("ops without output");
    expect_.clear();
  }

  void fixed_scale(bool on) {
    fixed_scale_ = on;
    for (int t = 0; t < kTen; ++t) scale_[t] = 0x0100;
    drive_scales();
  }

 private:
  void drive_scales() {
    uint64_t v = 0;
    for (int t = 0; t < kTen; ++t) v |= static_cast<uint64_t>(scale_[t]) << (16 * t);
    top_->csr_cfg_llr_scale = v;
  }

  void check_output() {
    if (expect_.empty()) {
      fail("output without an op");
      return;
    }
    const Expect e = expect_.front();
    expect_.pop_front();
    if (e.cycle != cycle_) fail("output latency");
    if (static_cast<int>(top_->dm_io_meta) != e.meta) fail("op record not carried");
    const mtr::Bits got = get_bits(top_->dm_io_llr, kLlrVecW);
    if (got != e.llr) {
      char text[200];
      const int q = mtr::mod_bits(e.batch->mod);
      bool found = false;
      for (int j = 0; j < e.batch->layers * q && !found; ++j) {
        if (llr_at(got, j) != llr_at(e.llr, j)) {
          std::snprintf(text, sizeof text, "%s mod %d op %d layer %d bit %d got %" PRId64 " expected %" PRId64,
                        e.batch->label.c_str(), e.batch->mod, e.op, j / q, j % q, llr_at(got, j), llr_at(e.llr, j));
          fail(text);
          found = true;
          const int k = j / q;
          if (failures < 6) {
            std::printf("  mu %d v %d vexp %d scale %d x (%" PRId64 ", %" PRId64 ") mg %" PRId64 " ge %d\n",
                        e.batch->hdr.mu[k], e.batch->hdr.v[k], e.batch->hdr.vexp, e.scale, e.x[k].re, e.x[k].im,
                        e.params[k].mg, e.params[k].ge);
          }
        }
      }
      if (!found) fail(e.batch->label + " LLR vector differs past the layer count");
    }

    // LABEL SIGNS, independent of the model
    const int q = mtr::mod_bits(e.batch->mod);
    for (int j = 0; j < e.batch->layers * q; ++j) {
      const int64_t v = llr_at(got, j);
      if (v == 31 || v == -32) ++saturated;
    }
    if (!e.batch->labels.empty()) {
      for (int k = 0; k < e.batch->layers; ++k) {
        const unsigned label = e.batch->labels[e.op][k];
        for (int bit = 0; bit < q; ++bit) {
          const int64_t v = llr_at(got, k * q + bit);
          const bool one = (label >> bit) & 1u;
          if (v == 0 || (v < 0) != one) {
            char text[160];
            std::snprintf(text, sizeof text, "%s mod %d label %u bit %d has LLR %" PRId64, e.batch->label.c_str(),
                          e.batch->mod, label, bit, v);
            fail(text);
          }
          ++label_checks;
        }
      }
    }
    ++checked;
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
  std::unique_ptr<Vmtr_demap> top_;
  uint64_t cycle_ = 0;
  uint16_t scale_[kTen];
  bool fixed_scale_ = false;
  std::deque<Expect> expect_;
  std::vector<int> scale_at_header_;
  int admm_batches_ = 0;
  int next_jid_[kTen] = {};
  int job_serial_ = 0;
  bool open_[kTen] = {};  // the tenant's last batch left its job open
  int open_jid_[kTen] = {};
  int open_job_[kTen] = {};
  bool ever_header_[kTen] = {};
  uint64_t prev_job_end_[kTen] = {};  // last op issue of the previous header's job
  int last_jid_[kTen] = {};
  int dropped_job_[kTen] = {};  // job of the tenant's previous header when that one was dropped
  bool dl_since_[kTen] = {};    // a DL header of the tenant came after its last UL header
  mtr::DemapScale scale_model_{sizes()};
  uint16_t held_[kTen] = {};
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }
  Verilated::commandArgs(argc, argv);
  std::printf("mtr_demap ANT=%d LAY=%d seed=%" PRIu64 "\n", kAnt, kLay, seed);

  Bench bench(seed);
  bench.reset();

  // TS 38.211 labels at high SINR, unit gain and gain near two
  bench.fixed_scale(true);
  {
    std::vector<Batch> batches;
    for (int mod = 0; mod < 4; ++mod) batches.push_back(bench.label_batch(mod, 32768, 1.0));
    for (int mod = 0; mod < 4; ++mod) batches.push_back(bench.label_batch(mod, 65000, 1.0));
    batches.push_back(bench.full_scale_batch());
    bench.run(batches);
  }
  const int label_checks = bench.label_checks;
  const int saturated_labels = bench.saturated;
  std::printf("labels: %d LLR signs checked, %d saturated\n", label_checks, saturated_labels);
  if (label_checks == 0 || saturated_labels == 0) bench.fail("label test checked nothing or never saturated");

  // random batches back to back, per-tenant scales changing
  bench.fixed_scale(false);
  {
    std::vector<Batch> batches;
    for (int i = 0; i < 40; ++i) batches.push_back(bench.random_batch(1 + static_cast<int>(bench.rng()() % 48)));
    bench.run(batches);
  }
  std::printf("random: %" PRIu64 " vectors checked in all, %" PRIu64 " of them ADMM, %d saturated LLRs\n",
              bench.checked, bench.admm_ops, bench.saturated);
  if (bench.admm_ops == 0) bench.fail("no ADMM op was demapped");

  // jobs of several batches with dropped records in between
  for (int round = 0; round < 4; ++round) {
    std::vector<Batch> batches;
    for (int i = 0; i < 30; ++i) {
      const int pick = static_cast<int>(bench.rng()() % 8);
      if (pick == 0) {
        batches.push_back(bench.dropped_batch(static_cast<int>(bench.rng()() % kTen), 0, false, -1));
      } else if (pick == 1) {
        batches.push_back(bench.dl_batch(static_cast<int>(bench.rng()() % kTen), bench.rng()() % 2 == 0, -1));
      } else {
        batches.push_back(bench.random_batch(1 + static_cast<int>(bench.rng()() % 24)));
      }
    }
    bench.run(batches);
  }

  // Back to back on one tenant. The second job's first header arrives before the first job has
  // issued its last op and must take the new scale. A dropped header starts its job as well.
  {
    std::vector<Batch> batches;
    batches.push_back(bench.mmse_batch(1, 3, 40, true, 0x0100));
    batches.push_back(bench.mmse_batch(1, 4, 30, false, 0x0040));
    batches.push_back(bench.mmse_batch(1, 4, 12, true, 0x0200));
    batches.push_back(bench.dropped_batch(1, 5, false, 0x0071));
    batches.push_back(bench.mmse_batch(1, 5, 20, true, 0x0019));
    batches.push_back(bench.mmse_batch(1, 6, 20, true, 0x00C0));
    bench.run(batches, false);
  }

  // A job with the id of the tenant's previous job, as when fifteen jobs between them ended
  // before reaching the demapper. Its first header carries the job start and takes the new scale.
  {
    std::vector<Batch> batches;
    batches.push_back(bench.mmse_batch(1, 7, 20, true, 0x0060));
    batches.push_back(bench.mmse_batch(1, 7, 20, false, 0x01A0));
    batches.push_back(bench.mmse_batch(1, 7, 10, true, 0x0033));
    batches.push_back(bench.mmse_batch(1, 7, 20, true, 0x0150));
    bench.run(batches, false);
  }

  // A DL record of the same tenant between two batches of an UL job, with a new scale committed
  // at its header. Its read faults, so the header reads as kind MMSE with the job start flag.
  // The UL job keeps its scale, and so does the next one after a DL header that is not faulted.
  {
    std::vector<Batch> batches;
    batches.push_back(bench.mmse_batch(1, 8, 20, false, 0x0060));
    batches.push_back(bench.dl_batch(1, true, 0x01A0));
    batches.push_back(bench.mmse_batch(1, 8, 20, true, 0x01A0));
    batches.push_back(bench.mmse_batch(1, 9, 20, false, 0x0044));
    batches.push_back(bench.dl_batch(1, false, 0x0101));
    batches.push_back(bench.mmse_batch(1, 9, 20, true, 0x0101));
    bench.run(batches, false);
  }

  std::printf("LLR scale: %" PRIu64 " headers sampled it, %" PRIu64 " kept their job's, %" PRIu64
              " of those while the committed value differed, %" PRIu64 " jobs started before the previous"
              " job's last op, %" PRIu64 " headers kept a dropped header's scale, %" PRIu64
              " jobs with the previous job's id took a new scale\n",
              bench.sampled_headers, bench.held_headers, bench.held_changes, bench.early_starts,
              bench.dropped_holds, bench.repeated_ids);
  if (bench.sampled_headers == 0 || bench.held_changes == 0) {
    bench.fail("no header kept its job's scale across a change of the committed one");
  }
  if (bench.early_starts == 0) bench.fail("no job started with a new scale before the previous job's last op");
  if (bench.dropped_holds == 0) bench.fail("no header kept the scale of a dropped header of its job");
  if (bench.repeated_ids == 0) bench.fail("no job with the previous job's id took a new scale");
  std::printf("DL headers: %" PRIu64 ", %" PRIu64 " UL headers after one kept their job's changed scale\n",
              bench.dl_headers, bench.dl_holds);
  if (bench.dl_holds == 0) bench.fail("no UL header after a DL header kept its job's scale");

  if (bench.failures == 0) {
    std::printf("PASS mtr_demap %" PRIu64 " vectors bit-exact\n", bench.checked);
    return 0;
  }
  std::printf("FAIL mtr_demap %d mismatches\n", bench.failures);
  return 1;
}
