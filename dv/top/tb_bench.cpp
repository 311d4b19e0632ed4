#include "tb_bench.h"

#include <cmath>
#include <cstdio>

namespace tb {

mtr::CInt q312(mtr::CDouble p) {
  mtr::CInt c;
  c.re = mtr::saturate(std::llround(p.real() * 4096.0), 16);
  c.im = mtr::saturate(std::llround(p.imag() * 4096.0), 16);
  return c;
}

mtr::Sizes build_sizes() {
  mtr::Sizes s;
  s.ant = kAnt;
  s.lay = kLay;
  s.ten = kTen;
  return s;
}

std::string hex32(uint32_t v) {
  char buf[16];
  std::snprintf(buf, sizeof(buf), "0x%08x", v);
  return buf;
}

Bench::Bench(Env& e) : env(e), sz(build_sizes()), data_rng(e.seed * 0x9E3779B97F4A7C15ull + 1) {
  env.expecting = [this] { return packets_pending() || !env.ant.idle() || !env.est.idle() || !env.lay.idle(); };
}

// BRING-UP
void Bench::reset(int cycles) {
  env.assert_reset(cycles);
  env.step(2);
}

void Bench::start_strobes(int sym_cycles) {
  host.sym_cycles = uint16_t(sym_cycles);
  env.write(kHostSymCycles, uint32_t(sym_cycles));
  env.set_symbol_cycles(sym_cycles);
  env.strobes_on(true);
}

void Bench::setup_host(int t) {
  const mtr::TenantCfg& c = cfg[t];
  env.write(host_tenant_reg(t, kHostCmemBase), uint32_t(c.cmem_base));
  env.write(host_tenant_reg(t, kHostCmemLimit), uint32_t(c.cmem_limit));
  env.write(host_tenant_reg(t, kHostAingBase), uint32_t(c.aing_base));
  env.write(host_tenant_reg(t, kHostAingSize), uint32_t(c.aing_size));
  env.write(host_tenant_reg(t, kHostLingBase), uint32_t(c.ling_base));
  env.write(host_tenant_reg(t, kHostLingSize), uint32_t(c.ling_size));
  env.write(host_tenant_reg(t, kHostEgrBase), uint32_t(c.egr_base));
  env.write(host_tenant_reg(t, kHostEgrSize), uint32_t(c.egr_size));
  env.write(host_tenant_reg(t, kHostRsv), c.rsv);
  env.write(host_tenant_reg(t, kHostFbud), uint32_t(c.fbud));
  env.write(host_tenant_reg(t, kHostRate), uint32_t(c.rate));
}

void Bench::enable(unsigned mask) { env.write(kHostTenEn, mask); }

void Bench::write_config(int t) {
  const mtr::TenantCfg& c = cfg[t];
  env.write(tenant_reg(t, kCfgNprb), uint32_t(c.nprb));
  env.write(tenant_reg(t, kCfgBundle), uint32_t(c.bundle));
  env.write(tenant_reg(t, kCfgKinds), c.kinds);
  env.write(tenant_reg(t, kCfgRho), c.rho);
  env.write(tenant_reg(t, kCfgFloor), c.floor);
  env.write(tenant_reg(t, kCfgLlrScale), c.llr_scale);
  env.write(tenant_reg(t, kCfgUlDeadline), c.ul_deadline);
  env.write(tenant_reg(t, kCfgDlLead), c.dl_lead);
  env.write(tenant_reg(t, kCfgAdmmBudget), uint32_t(c.admm_budget));
  env.write(tenant_reg(t, kCfgAutoThr), c.auto_thr);
  env.write(tenant_reg(t, kCfgZfSigma2), c.zf_sigma2);
  env.write(tenant_reg(t, kCfgZfPower), c.zf_power);
  for (size_t a = 0; a < c.dl_gain.size(); ++a) env.write(tenant_reg(t, kDlGain + 4 * uint32_t(a)), c.dl_gain[a]);
  env.write(tenant_reg(t, kCommit), 1);
}

void Bench::commit_and_wait(int t) {
  write_config(t);
  env.wait_until([&] { return (env.read(tenant_reg(t, kCommit)) & 1) == 0; },
                 uint64_t(env.symbol_cycles()) * (kSymsPerSlot + 2), "commit at a slot strobe");
}

// One tenant owning every shared memory, MMSE only.
void Bench::default_tenant(int t, int nprb, int bundle) {
  mtr::TenantCfg& c = cfg[t];
  c = mtr::TenantCfg();
  c.nprb = nprb;
  c.bundle = bundle;
  c.kinds = 1u << mtr::KIND_MMSE;
  c.rho = 4000;
  c.floor = 0;
  c.llr_scale = 0x0100;
  c.ul_deadline = uint16_t(std::min(65535, 2 * host.sym_cycles));
  c.rsv = host.sym_cycles;
  c.fbud = 200;
  c.rate = 100;
  c.cmem_base = 0;
  c.cmem_limit = sz.cmem_depth();
  c.aing_base = 0;
  c.aing_size = 512;
  c.ling_base = 0;
  c.ling_size = 256;
  c.egr_base = 0;
  c.egr_size = 4096;
}

// DESCRIPTORS
ApbResult Bench::push(int t, const mtr::Desc& d) {
  std::array<uint32_t, 3> w = d.pack();
  env.write(tenant_reg(t, kDesc0), w[0]);
  env.write(tenant_reg(t, kDesc1), w[1]);
  ApbResult r = env.apb(true, tenant_reg(t, kDesc2), w[2]);
  if (!r.slverr) ++admitted[t];
  return r;
}

bool Bench::push_ok(int t, const mtr::Desc& d) {
  ApbResult r = push(t, d);
  if (r.slverr) {
    std::vector<uint32_t> log = read_error_log(t);
    env.fail("descriptor tag " + std::to_string(d.tag) + " refused, error log " +
             (log.empty() ? std::string("empty") : hex32(log.back())));
    return false;
  }
  return true;
}

// STIMULUS
void Bench::check_fits(const mtr::Desc& d) {
  int groups = 0;
  for (int k = 0; k < 4; ++k) groups += (d.mask >> k) & 1;
  if (d.layers >= 1 && d.layers <= sz.lay && d.layers <= groups * sz.lane_ant()) return;
  env.fatal("job tag " + std::to_string(d.tag) + " of " + std::to_string(d.layers) + " layers on mask " +
            std::to_string(d.mask & 0xF) + " does not fit the build of " + std::to_string(sz.ant) + " antennas and " +
            std::to_string(sz.lay) + " layers");
}

EstJob Bench::make_est(int t, const mtr::Desc& d, double scale, mtr::Rng* rng) {
  check_fits(d);
  mtr::Rng& data = rng ? *rng : data_rng;
  EstJob job;
  job.desc = d;
  int groups = mtr::job_groups(d, cfg[t]);
  for (int g = 0; g < groups; ++g) {
    mtr::DMat h = mtr::rayleigh(data, sz.ant, sz.lay);
    job.h_double.push_back(h);
    job.h.push_back(mtr::quantize16(h, scale));
  }
  return job;
}

void Bench::send_est(int t, const EstJob& job) {
  for (size_t g = 0; g < job.h.size(); ++g) {
    for (int a = 0; a < sz.ant; ++a) {
      EstRow r;
      r.tenant = t;
      r.slot = job.desc.slot;
      r.group = int(g);
      r.last = a == sz.ant - 1;
      for (int l = 0; l < sz.lay; ++l) {
        const mtr::CInt& c = job.h[g][a * sz.lay + l];
        r.lay[l].i = int16_t(c.re);
        r.lay[l].q = int16_t(c.im);
      }
      env.est.push(r);
    }
  }
}

// Vectors y = H s + n over the job's PRB range, H taken from the group that
// holds each PRB. Groups lie on the carrier's bundle grid.
UlJob Bench::make_ul(int t, const mtr::Desc& d, const EstJob& est, double noise_std, mtr::Rng* rng) {
  check_fits(d);
  mtr::Rng& data = rng ? *rng : data_rng;
  UlJob job;
  job.desc = d;
  int per_group = cfg[t].prbs_per_group();
  int nbits = mtr::mod_bits(d.mod);
  for (int prb = d.prb0; prb < d.prb0 + d.nprb; ++prb) {
    int g = prb / per_group - est.desc.prb0 / per_group;
    if (g < 0) g = 0;
    if (g >= int(est.h.size())) g = int(est.h.size()) - 1;
    const mtr::CMat& h = est.h[g];
    for (int sc = 0; sc < 12; ++sc) {
      std::vector<mtr::CDouble> s(sz.lay, 0.0);
      std::vector<mtr::CInt> s_int(sz.lay);
      for (int l = 0; l < d.layers; ++l) {
        unsigned label = unsigned(data.below(1 << nbits));
        s[l] = mtr::qam_point(d.mod, label);
        s_int[l].re = label;
      }
      mtr::DVec n = mtr::noise(data, sz.ant, noise_std * noise_std);
      mtr::CVec y(sz.ant);
      for (int a = 0; a < sz.ant; ++a) {
        mtr::CDouble acc = n[a];
        for (int l = 0; l < d.layers; ++l) {
          const mtr::CInt& c = h[a * sz.lay + l];
          acc += mtr::CDouble(double(c.re), double(c.im)) * s[l];
        }
        y[a].re = mtr::saturate(std::llround(acc.real()), 16);
        y[a].im = mtr::saturate(std::llround(acc.imag()), 16);
      }
      job.y.push_back(y);
      job.s.push_back(s_int);
    }
  }
  job.expected = mtr::ul_job(sz, d, cfg[t], est.bank, job.y, t, mtr::ST_OK);
  return job;
}

void Bench::send_ul(int t, const UlJob& job) {
  size_t n = job.y.size();
  for (size_t k = 0; k < n; ++k) {
    AntVector v;
    v.tenant = t;
    v.slot = job.desc.slot;
    v.symbol = job.desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == n;
    for (int a = 0; a < sz.ant; ++a) {
      v.ant[a].i = int16_t(job.y[k][a].re);
      v.ant[a].q = int16_t(job.y[k][a].im);
    }
    env.ant.push(v);
  }
}

// Copy of h with user b made identical to user a.
mtr::CMat Bench::identical_users(const mtr::CMat& h, int a, int b) {
  mtr::CMat out = h;
  for (int r = 0; r < sz.ant; ++r) out[r * sz.lay + b] = out[r * sz.lay + a];
  return out;
}

// Layer vectors of random points of the job's modulation on its layers. The
// layers above carry random values too, which the precoder must ignore.
DlJob Bench::make_dl(int t, const mtr::Desc& d, const EstJob& est, mtr::Rng* rng) {
  check_fits(d);
  mtr::Rng& data = rng ? *rng : data_rng;
  DlJob job;
  job.desc = d;
  int nbits = mtr::mod_bits(d.mod);
  for (int k = 0; k < d.nvec(); ++k) {
    mtr::CVec s(sz.lay);
    for (int l = 0; l < sz.lay; ++l) {
      if (l < d.layers) {
        s[l] = q312(mtr::qam_point(d.mod, unsigned(data.below(1 << nbits))));
      } else {
        s[l].re = int16_t(data.next());
        s[l].im = int16_t(data.next());
      }
    }
    job.s.push_back(s);
  }
  job.expected = mtr::dl_job(sz, d, cfg[t], est.bank, job.s, t, mtr::ST_OK);
  return job;
}

static LayVector lay_vector(int t, const DlJob& job, size_t k) {
  LayVector v;
  v.tenant = t;
  v.slot = job.desc.slot;
  v.symbol = job.desc.sym;
  v.sos = k == 0;
  v.last = k + 1 == job.s.size();
  for (int l = 0; l < kLay; ++l) {
    v.lay[l].i = int16_t(job.s[k][l].re);
    v.lay[l].q = int16_t(job.s[k][l].im);
  }
  return v;
}

void Bench::send_dl(int t, const DlJob& job) {
  for (size_t k = 0; k < job.s.size(); ++k) env.lay.push(lay_vector(t, job, k));
}

uint64_t Bench::schedule_dl(int t, const DlJob& job, uint64_t start, double rate, size_t count) {
  uint64_t at = start;
  for (size_t k = 0; k < count && k < job.s.size(); ++k) {
    at = start + uint64_t(double(k) / rate);
    env.lay.push_at(lay_vector(t, job, k), at);
  }
  return at;
}

// SCOREBOARD
void Bench::expect_packet(int t, const std::string& name, const mtr::UlResult& r, int layers, int mod) {
  ExpectedPacket e;
  e.name = name;
  e.beats = r.beats;
  e.layers = layers;
  e.bits = mtr::mod_bits(mod);
  e.x = r.x;
  expected[t].push_back(e);
}

void Bench::expect_completion(int t, uint32_t entry, const std::string& name) {
  completions[t].push_back({entry, name});
}

void Bench::expect_dl(int t, const std::string& name, const std::vector<mtr::DlBeat>& beats) {
  if (beats.empty()) return;  // a job closed before any vector leaves no packet
  expected_dl[t].push_back(ExpectedDl{name, beats});
}

bool Bench::packets_pending() const {
  for (int t = 0; t < kTen; ++t) {
    if (!expected[t].empty() || !expected_dl[t].empty()) return true;
  }
  return false;
}

void Bench::compare_dl(int t, const ExpectedDl& e, const DlRxPacket& p) {
  std::string where = e.name + " (tenant " + std::to_string(t) + ")";
  if (p.beats.size() != e.beats.size()) {
    env.fail(where + ": dl_ant_m packet of " + std::to_string(p.beats.size()) + " beats, expected " +
             std::to_string(e.beats.size()));
  }
  size_t n = std::min(p.beats.size(), e.beats.size());
  for (size_t b = 0; b < n; ++b) {
    const mtr::DlBeat& want = e.beats[b];
    const DlRxBeat& got = p.beats[b];
    if (got.tid != want.tid || got.user != want.user || got.last != want.last) {
      env.fail(where + ": beat " + std::to_string(b) + " TID " + std::to_string(got.tid) + " TUSER " +
               hex32(uint32_t(got.user)) + " TLAST " + std::to_string(got.last) + ", expected " +
               std::to_string(want.tid) + " " + hex32(uint32_t(want.user)) + " " + std::to_string(want.last));
      return;
    }
    for (int a = 0; a < sz.ant; ++a) {
      uint32_t w = (uint32_t(uint16_t(want.ant[a].im)) << 16) | uint16_t(want.ant[a].re);
      if (got.ant[a] == w) continue;
      char buf[160];
      std::snprintf(buf, sizeof(buf), ": beat %zu antenna %d got %08x expected %08x (cycle %llu)", b, a, got.ant[a], w,
                    (unsigned long long)got.cycle);
      env.fail(where + buf);
      return;
    }
  }
  ++dl_packets_checked;
}

void Bench::check_dl() {
  for (int t = 0; t < kTen; ++t) {
    while (!env.dl.packets[t].empty()) {
      DlRxPacket p = env.dl.packets[t].front();
      env.dl.packets[t].pop_front();
      dl_log[t].push_back(p);
      if (!scored[t]) continue;
      if (expected_dl[t].empty()) {
        env.fail("unexpected dl_ant_m packet for tenant " + std::to_string(t) + " with " +
                 std::to_string(p.beats.size()) + " beats");
        continue;
      }
      compare_dl(t, expected_dl[t].front(), p);
      expected_dl[t].pop_front();
    }
  }
}

void Bench::check_dl_registers(int t, mtr::DlOut& model, const std::string& what) {
  uint32_t report = env.read(tenant_reg(t, kDlReport));
  if (report != model.report_register(t)) {
    env.fail(what + ": DL_REPORT " + hex32(report) + ", expected " + hex32(model.report_register(t)));
  }
  int bad = 0;
  for (int a = 0; a < sz.ant; ++a) {
    uint32_t power = env.read(tenant_reg(t, kDlPower + 4 * uint32_t(a)));
    uint32_t clip = env.read(tenant_reg(t, kDlClip + 4 * uint32_t(a)));
    uint32_t want_clip = model.read_clip(t, a);
    if ((power != model.power(t, a) || clip != want_clip) && bad++ < 4) {
      env.fail(what + ": antenna " + std::to_string(a) + " DL_POWER " + std::to_string(power) + " expected " +
               std::to_string(model.power(t, a)) + ", DL_CLIP " + std::to_string(clip) + " expected " +
               std::to_string(want_clip));
    }
  }
  // The read cleared every clip counter.
  if (env.read(tenant_reg(t, kDlClip)) != 0) env.fail(what + ": DL_CLIP_0 not cleared by its read");
}

void Bench::compare(int t, const ExpectedPacket& e, const LlrPacket& p) {
  std::string where = e.name + " (tenant " + std::to_string(t) + ")";
  if (p.beats.size() != e.beats.size()) {
    env.fail(where + ": " + std::to_string(p.beats.size()) + " beats, expected " +
             std::to_string(e.beats.size()) + ", status " + std::to_string(p.status) + " expected " +
             std::to_string(e.beats.empty() ? -1 : e.beats.back().user));
  }
  if (!e.beats.empty() && p.status != e.beats.back().user) {
    env.fail(where + ": status " + std::to_string(p.status) + ", expected " +
             std::to_string(e.beats.back().user));
  }
  size_t n = std::min(p.beats.size(), e.beats.size());
  int beat_bits = sz.llr_beat_w();
  for (size_t b = 0; b < n; ++b) {
    const mtr::Bits& want = e.beats[b].data;
    for (int w = 0; w < beat_bits / 32; ++w) {
      uint32_t exp_word = uint32_t(want.get(32 * w, 32));
      uint32_t got_word = p.beats[b].data[w];
      if (exp_word == got_word) continue;
      int bit = 0;
      while (((exp_word ^ got_word) >> bit & 1) == 0) ++bit;
      long pos = long(b) * beat_bits + 32 * w + bit;
      long llr = pos / 6;
      long per_vec = long(e.layers) * e.bits;
      long vec = llr / per_vec;
      int layer = int((llr % per_vec) / e.bits);
      int lbit = int(llr % e.bits);
      // Both LLR values, read across a beat boundary when needed.
      auto llr_at = [&](bool exp_side) {
        int v = 0;
        for (int k = 0; k < 6; ++k) {
          long q = llr * 6 + k;
          size_t qb = size_t(q / beat_bits);
          int qo = int(q % beat_bits);
          int bitv = 0;
          if (exp_side) {
            if (qb < e.beats.size()) bitv = int(e.beats[qb].data.get(qo, 1));
          } else if (qb < p.beats.size()) {
            bitv = (p.beats[qb].data[qo / 32] >> (qo % 32)) & 1;
          }
          v |= bitv << k;
        }
        return v >= 32 ? v - 64 : v;
      };
      char buf[256];
      std::snprintf(buf, sizeof(buf),
                    ": beat %zu word %d got %08x expected %08x, first LLR %ld (vector %ld layer %d bit %d) "
                    "got %d expected %d",
                    b, w, got_word, exp_word, llr, vec, layer, lbit, llr_at(false), llr_at(true));
      std::string detail;
      if (vec < long(e.x.size()) && layer < int(e.x[vec].size())) {
        char xb[96];
        std::snprintf(xb, sizeof(xb), ", model x = %lld%+lldj (Q3.12)", (long long)e.x[vec][layer].re,
                      (long long)e.x[vec][layer].im);
        detail = xb;
      }
      env.fail(where + buf + detail);
      return;
    }
    if (p.beats[b].last != e.beats[b].last) env.fail(where + ": TLAST at beat " + std::to_string(b));
  }
  ++packets_checked;
  llrs_checked += long(n) * beat_bits / 6;
}

void Bench::check_packets() {
  check_dl();
  for (int t = 0; t < kTen; ++t) {
    while (!env.sink.packets[t].empty()) {
      LlrPacket p = env.sink.packets[t].front();
      env.sink.packets[t].pop_front();
      received_log[t].push_back(p);
      if (!scored[t]) continue;
      if (expected[t].empty()) {
        env.fail("unexpected llr_m packet for tenant " + std::to_string(t) + " with " +
                 std::to_string(p.beats.size()) + " beats, status " + std::to_string(p.status));
        continue;
      }
      compare(t, expected[t].front(), p);
      expected[t].pop_front();
    }
  }
}

bool Bench::drain(uint64_t max_cycles) {
  uint64_t end = env.cycle() + max_cycles;
  while (true) {
    check_packets();
    if (!packets_pending() && env.ant.idle() && env.est.idle() && env.lay.idle()) return true;
    if (env.cycle() >= end) {
      for (int t = 0; t < kTen; ++t) {
        for (const ExpectedPacket& e : expected[t]) env.fail("packet not received: " + e.name);
        for (const ExpectedDl& e : expected_dl[t]) env.fail("dl_ant_m packet not received: " + e.name);
        expected[t].clear();
        expected_dl[t].clear();
      }
      return false;
    }
    env.step();
  }
}

void Bench::check_completions(int t, uint64_t max_cycles) {
  size_t want = completions[t].size();
  uint64_t end = env.cycle() + max_cycles;
  while ((env.read(tenant_reg(t, kCqCount)) & 0x1F) < want) {
    check_packets();
    if (env.cycle() >= end) {
      env.fail("tenant " + std::to_string(t) + " completion queue holds fewer than " +
               std::to_string(want) + " entries");
      break;
    }
    env.step(16);
  }
  while (!completions[t].empty()) {
    uint32_t got = env.read(tenant_reg(t, kCqHead));
    auto want_entry = completions[t].front();
    completions[t].pop_front();
    if (got != want_entry.first) {
      env.fail("completion of " + want_entry.second + ": got " + hex32(got) + ", expected " +
               hex32(want_entry.first));
    }
  }
  uint32_t extra = env.read(tenant_reg(t, kCqHead));
  if (extra != 0) env.fail("unexpected completion entry " + hex32(extra));
}

std::vector<uint32_t> Bench::read_error_log(int t) {
  std::vector<uint32_t> out;
  for (int k = 0; k < 20; ++k) {
    uint32_t e = env.read(tenant_reg(t, kErrLog));
    if (e == 0) break;
    out.push_back(e);
  }
  return out;
}

std::vector<uint32_t> Bench::read_host_error_log() {
  std::vector<uint32_t> out;
  for (int k = 0; k < 20; ++k) {
    uint32_t e = env.read(kHostErrLog);
    if (e == 0) break;
    out.push_back(e);
  }
  return out;
}

}  // namespace tb
