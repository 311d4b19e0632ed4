#include "tb_plan.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_probe.h"

namespace tb {

void Cues::ul(const Stream& s, int slot, int symbol, uint64_t offset, double rate, size_t count) {
  Cue c;
  c.slot = slot & 0xFF;
  c.symbol = symbol;
  c.offset = offset;
  c.rate = rate;
  c.count = count;
  c.ul = &s;
  list.push_back(c);
}

void Cues::dl(const DlStream& s, int slot, int symbol, uint64_t offset, double rate, size_t count) {
  Cue c;
  c.slot = slot & 0xFF;
  c.symbol = symbol;
  c.offset = offset;
  c.rate = rate;
  c.count = count;
  c.dl = &s;
  list.push_back(c);
}

void Cues::arm(Multi& m) {
  m.env.on_strobe = [this, &m](int slot, int symbol, uint64_t cycle) {
    for (const Cue& c : list) {
      if (c.slot != slot || c.symbol != symbol) continue;
      if (c.ul) m.schedule(*c.ul, cycle + c.offset, c.rate, std::min(c.count, c.ul->job.y.size()));
      if (c.dl) m.b.schedule_dl(c.dl->tenant, c.dl->job, cycle + c.offset, c.rate, std::min(c.count, c.dl->job.s.size()));
    }
  };
}

bool run_to_end(Multi& m, uint64_t max_cycles) {
  const uint64_t end = m.env.cycle() + max_cycles;
  while (m.b.packets_pending() && m.env.cycle() < end && m.env.fail_count() <= m.env.max_failures) {
    m.env.step();
    m.b.check_packets();
  }
  return m.b.drain(2000);
}

void expect_and_push(Multi& m, Stream& s) {
  m.track(&s);
  m.expect(s);
  m.b.push_ok(s.tenant, s.job.desc);
}

void expect_and_push(Multi& m, DlStream& s) {
  s.jid = m.b.admitted[s.tenant] % 16;
  m.b.expect_dl(s.tenant, s.name, s.job.expected.beats);
  m.b.expect_completion(s.tenant, s.job.expected.completion, s.name);
  m.b.push_ok(s.tenant, s.job.desc);
}

DlStream make_dl(Multi& m, int t, const EstJob& est, int slot, int symbol, int prb0, int nprb, int layers,
                 mtr::Rng& rng) {
  DlStream s;
  s.tenant = t;
  mtr::Desc d;
  d.type = mtr::JOB_DL;
  d.tag = m.next_tag[t]++ & 0xFF;
  d.slot = slot & 0xFF;
  d.sym = symbol;
  d.prb0 = prb0;
  d.nprb = nprb;
  d.mask = est.desc.mask;
  d.layers = layers;
  d.kind = mtr::KIND_ZF;
  d.mod = int(rng.below(4));
  s.job = m.b.make_dl(t, d, est, &rng);
  s.name = "tenant " + std::to_string(t) + " DL tag " + std::to_string(d.tag) + " slot " + std::to_string(slot & 0xFF) +
           " symbol " + std::to_string(symbol);
  return s;
}

std::pair<int, int> previous_symbol(int slot, int symbol) {
  if (symbol > 0) return {slot & 0xFF, symbol - 1};
  return {(slot - 1) & 0xFF, kSymsPerSlot - 1};
}

void check_clean(Multi& m, int t, const std::vector<int>& allowed) {
  const std::string who = "tenant " + std::to_string(t);
  uint32_t drops = m.env.read(tenant_reg(t, kCntDrop));
  if (drops != 0) {
    m.env.fail(who + ": CNT_DROP " + std::to_string(drops));
    std::vector<uint32_t> log = m.b.read_error_log(t);
    for (size_t k = 0; k < log.size() && k < 4; ++k) m.env.note(who + " error log " + hex32(log[k]));
  }
  for (int st = 1; st < 8; ++st) {
    if (std::find(allowed.begin(), allowed.end(), st) != allowed.end()) continue;
    uint32_t n = m.env.read(tenant_reg(t, kCntAbort + 4 * uint32_t(st)));
    if (n != 0) m.env.fail(who + ": CNT_ABORT_" + std::to_string(st) + " " + std::to_string(n));
  }
}

// Every LLR of a box-limited layer lies between the smallest and largest value
// the demapper gives anywhere in [-B, B] on both parts, which the scan below
// finds over every Q3.12 value of the box.
void check_box(Multi& m, const Stream& s, const EstJob& est, const LlrPacket& p) {
  const mtr::Sizes& sz = m.b.sz;
  const mtr::Desc& d = s.job.desc;
  const int q = mtr::mod_bits(d.mod);
  const int per_vec = d.layers * q;
  const int64_t box = mtr::admm_box(d.mod);
  const mtr::TenantCfg& cfg = m.b.cfg[s.tenant];
  const int bundle = 2 << est.bank.bundle;
  const int g0 = est.bank.prb0 / bundle;
  struct Range {
    std::vector<int> lo, hi;
  };
  std::vector<Range> ranges(est.bank.records.size());
  std::vector<bool> have(est.bank.records.size(), false);
  int outside = 0;
  for (size_t v = 0; v < s.job.expected.x.size(); ++v) {
    const int g = (d.prb0 + int(v) / 12) / bundle - g0;
    if (g < 0 || g >= int(est.bank.admm.size()) || !est.bank.admm[size_t(g)]) continue;
    for (int l = 0; l < d.layers; ++l) {
      const mtr::CInt& x = s.job.expected.x[v][size_t(l)];
      if (std::llabs(x.re) > box || std::llabs(x.im) > box) ++outside;
    }
  }
  if (outside) m.env.fail(s.name + ": model gives " + std::to_string(outside) + " ADMM outputs outside the box");

  const size_t vectors = std::min(s.job.y.size(), size_t(p.beats.size()) * size_t(sz.llr_beat_w()) / size_t(6 * per_vec));
  int bad = 0;
  for (size_t v = 0; v < vectors; ++v) {
    const int g = (d.prb0 + int(v) / 12) / bundle - g0;
    if (g < 0 || g >= int(ranges.size())) continue;
    const mtr::Record& rec = est.bank.records[size_t(g)];
    const mtr::Header h = mtr::header_unpack(sz, rec.words[0]);
    if (h.kind != mtr::KIND_ADMM) continue;
    if (!have[size_t(g)]) {
      std::vector<mtr::DemapLayer> params = mtr::demap_params(sz, h, cfg.llr_scale);
      Range& r = ranges[size_t(g)];
      r.lo.assign(size_t(per_vec), 1 << 20);
      r.hi.assign(size_t(per_vec), -(1 << 20));
      mtr::CVec x(size_t(sz.lay));
      for (int64_t value = -box; value <= box; ++value) {
        for (int l = 0; l < d.layers; ++l) x[size_t(l)] = mtr::CInt{value, value};
        std::vector<int> llr = mtr::demap_op(params, x, d.mod, d.layers);
        for (int j = 0; j < per_vec; ++j) {
          r.lo[size_t(j)] = std::min(r.lo[size_t(j)], llr[size_t(j)]);
          r.hi[size_t(j)] = std::max(r.hi[size_t(j)], llr[size_t(j)]);
        }
      }
      have[size_t(g)] = true;
    }
    const Range& r = ranges[size_t(g)];
    for (int j = 0; j < per_vec; ++j) {
      const long pos = (long(v) * per_vec + j) * 6;
      int value = 0;
      for (int k = 0; k < 6; ++k) {
        const long bit = pos + k;
        const LlrBeat& beat = p.beats[size_t(bit / sz.llr_beat_w())];
        const int o = int(bit % sz.llr_beat_w());
        value |= int((beat.data[o / 32] >> (o % 32)) & 1) << k;
      }
      if (value >= 32) value -= 64;
      if ((value < r.lo[size_t(j)] || value > r.hi[size_t(j)]) && bad++ < 4) {
        char buf[160];
        std::snprintf(buf, sizeof(buf), ": vector %zu layer %d bit %d LLR %d outside [%d, %d] of the box", v, j / q, j % q,
                      value, r.lo[size_t(j)], r.hi[size_t(j)]);
        m.env.fail(s.name + buf);
      }
    }
  }
}

MixRings rings_of(const Bench& b, unsigned mask) {
  MixRings r;
  int n = 0, sum_q = 0;
  for (int t = 0; t < kTen; ++t) {
    const bool counted = (mask >> t) & 1;
    r.quanta.push_back(counted ? mtr::turn_quantum(b.cfg[t].rsv) : 0);
    n += counted ? 1 : 0;
    sum_q += r.quanta.back();
  }
  for (int t = 0; t < kTen; ++t) {
    const bool counted = (mask >> t) & 1;
    r.need.push_back(counted ? mtr::ring_need(b.sz, b.cfg[t].rate, r.quanta[size_t(t)], sum_q, n) : 0);
    r.entries.push_back(counted ? b.cfg[t].aing_size : 0);
  }
  return r;
}

int check_drain_ring_peaks(Env& env, const Bench& b, const MixRings& rings, unsigned mask, unsigned checked,
                           const std::vector<mtr::Desc>& jobs, int ring, bool quiet) {
  std::vector<mtr::TenantLoad> mix;
  std::vector<int> index(kTen, -1);
  for (int t = 0; t < kTen; ++t) {
    if (rings.quanta[size_t(t)] == 0) continue;
    index[size_t(t)] = int(mix.size());
    mix.push_back({jobs[size_t(t)], b.cfg[t]});
  }
  std::vector<int> rates;
  std::vector<mtr::OwnLoad> own(kTen);
  for (int t = 0; t < kTen; ++t) {
    rates.push_back(b.cfg[t].rate);
    if (index[size_t(t)] >= 0) own[size_t(t)] = mtr::drain_ring_load(b.sz, mix, size_t(index[size_t(t)]));
  }
  return report_ring_peaks(env, b.sz, rings, rates, mask, checked, ring, own, quiet);
}

void account_dl(Multi& m, mtr::DlOut& model, const DlStream& s, size_t vectors) {
  std::vector<uint32_t> gains;
  for (int a = 0; a < m.b.sz.ant; ++a) gains.push_back(mtr::dl_gain(m.b.cfg[s.tenant], a));
  const size_t total = size_t(s.job.desc.nvec());
  for (size_t k = 0; k < vectors && k < s.job.expected.precoded.size(); ++k) {
    model.step(s.tenant, s.jid, k == 0, k + 1 == total, s.job.expected.precoded[k], gains);
  }
}

// HOST PAGE
std::vector<mtr::HostTenant> host_tenants(const Bench& b, unsigned mask) {
  std::vector<mtr::HostTenant> list;
  for (int t = 0; t < kTen; ++t) {
    const mtr::TenantCfg& c = b.cfg[t];
    mtr::HostTenant h;
    h.enabled = (mask >> t) & 1;
    h.rsv = c.rsv;
    h.rate = c.rate;
    h.aing_base = c.aing_base;
    h.aing_size = c.aing_size;
    h.ling_base = c.ling_base;
    h.ling_size = c.ling_size;
    h.egr_base = c.egr_base;
    h.egr_size = c.egr_size;
    h.cmem_base = c.cmem_base;
    h.cmem_limit = c.cmem_limit;
    list.push_back(h);
  }
  return list;
}

uint32_t first_op_allowance(const Bench& b, unsigned mask, int t) {
  return uint32_t(mtr::arb_first_op_bound(b.sz, mtr::host_quanta(host_tenants(b, mask)), size_t(t)));
}

void fit_shares(const mtr::Sizes& sz, std::vector<int>& rsv, const std::vector<int>& rates, unsigned mask) {
  for (int round = 0; round < 16; ++round) {
    bool changed = false;
    for (size_t t = 0; t < rsv.size(); ++t) {
      if (!((mask >> t) & 1)) continue;
      int others = 0;
      for (size_t u = 0; u < rsv.size(); ++u) {
        if (u != t && ((mask >> u) & 1)) others += mtr::turn_quantum(rsv[u]);
      }
      const int least = mtr::share_rsv_min(sz, rates[t], others);
      if (least > rsv[t]) {
        rsv[t] = least;
        changed = true;
      }
    }
    if (!changed) return;
  }
}

int MixRings::total() const {
  int sum = 0;
  for (int e : entries) sum += e;
  return sum;
}

MixRings mix_rings(const mtr::Sizes& sz, const std::vector<int>& rsv, const std::vector<int>& rates, unsigned mask,
                   int least, const std::vector<int>& own) {
  MixRings r;
  int n = 0, sum_q = 0;
  for (size_t t = 0; t < rsv.size(); ++t) {
    const bool counted = (mask >> t) & 1;
    r.quanta.push_back(counted ? mtr::turn_quantum(rsv[t]) : 0);
    n += counted ? 1 : 0;
    sum_q += r.quanta.back();
  }
  int given = 0, spread_rates = 0;
  for (size_t t = 0; t < rsv.size(); ++t) {
    const bool counted = (mask >> t) & 1;
    r.need.push_back(counted ? mtr::ring_need(sz, rates[t], r.quanta[t], sum_q, n) : 0);
    int size = r.need.back();
    if (counted && int(t) != least) {
      if (t < own.size()) size = std::max(size, own[t]);
      spread_rates += rates[t];
    }
    r.entries.push_back(size);
    given += size;
  }
  const int rest = std::max(0, sz.aing_depth() - given);
  for (size_t t = 0; t < rsv.size() && spread_rates > 0; ++t) {
    if (((mask >> t) & 1) && int(t) != least) r.entries[t] += rest * rates[t] / spread_rates;
  }
  return r;
}

int egress_rule(const mtr::Sizes& sz, const std::vector<int>& rsv, const std::vector<int>& rates, unsigned mask,
                size_t t, double beats_per_vector, int vectors) {
  const int egr_fix = 158;
  int n = 0, sum_q = 0, sum_w = 0;
  for (size_t u = 0; u < rsv.size(); ++u) {
    if (!((mask >> u) & 1)) continue;
    ++n;
    sum_q += mtr::turn_quantum(rsv[u]);
    sum_w += std::max(1, rates[u]);
  }
  const double w = std::max(1, rates[t]);
  const double share = 0.9 * w / sum_w;
  const double arrival = 256.0 * vectors / std::max(1, rates[t]);
  const double window = mtr::ring_hold(sz) + 2.0 * (n - 1) * mtr::tile_max(sz) +
                        2.0 * (sum_q - mtr::turn_quantum(rsv[t])) + double(n - 1) * (mtr::cost_max(sz) - 1);
  const double backlog = std::max(beats_per_vector * rates[t] * window / 256.0,
                                  beats_per_vector * vectors - share * (arrival - window));
  const int size = int(std::ceil(backlog + 2.0 * w * (sum_w - w) / sum_w + egr_fix));
  return size + (size & 1);
}

AdmmMix admm_mix() {
  AdmmMix x;
  if (kFullSize) {
    const int prbs[4] = {106, 273, 106, 51};
    const int jobs[4] = {40, 273, 40, 20};
    const int cmem[5] = {0, 1600, 5056, 6656, 8192};
    std::copy(prbs, prbs + 4, x.prbs);
    std::copy(jobs, jobs + 4, x.job_prbs);
    std::copy(cmem, cmem + 5, x.cmem);
    x.rsv_a = 1800;
    x.budget = 8;
  } else {
    const int prbs[4] = {24, 48, 12, 8};
    const int jobs[4] = {16, 24, 12, 8};
    const int rates[4] = {20, 50, 20, 10};
    const int cmem[5] = {0, 96, 192, 232, 256};
    x.sym = 3000;
    std::copy(prbs, prbs + 4, x.prbs);
    std::copy(jobs, jobs + 4, x.job_prbs);
    std::copy(rates, rates + 4, x.rate);
    std::copy(cmem, cmem + 5, x.cmem);
    x.rsv_a = 600;
    x.budget = 2;
  }
  return x;
}

int report_ring_peaks(Env& env, const mtr::Sizes& sz, const MixRings& rings, const std::vector<int>& rates,
                      unsigned mask, unsigned checked, int ring, const std::vector<mtr::OwnLoad>& own, bool quiet) {
  const RingLevels& levels = ring_levels();
  int margin = 1 << 30;
  for (int t = 0; t < kTen; ++t) {
    if (!((mask >> t) & 1)) continue;
    const int peak = levels.peak[t][ring];
    const mtr::OwnLoad load = size_t(t) < own.size() ? own[size_t(t)] : mtr::OwnLoad();
    const double bound = mtr::ring_peak_bound(sz, rates[size_t(t)], rings.quanta, size_t(t), load);
    char buf[260];
    std::snprintf(buf, sizeof(buf),
                  "%s%s tenant %d (RATE %d, quantum %d): %s ring peak %d of a partition of %d "
                  "(smallest accepted %d), bound %.0f%s",
                  quiet ? "" : "MEASURE ", env.test_name.c_str(), t, rates[size_t(t)], rings.quanta[size_t(t)], ring ? "layer" : "antenna", peak,
                  rings.entries[size_t(t)], rings.need[size_t(t)], std::ceil(bound), ((checked >> t) & 1) ? "" : " (not checked)");
    env.note(buf);
    if (peak == 0) env.fail("tenant " + std::to_string(t) + ": no ring occupancy reported");
    if ((checked >> t) & 1) margin = std::min(margin, int(std::floor(bound)) - peak);
    if (((checked >> t) & 1) && peak > bound) {
      env.fail("tenant " + std::to_string(t) + ": ring peak " + std::to_string(peak) + " above its bound " +
               std::to_string(int(std::ceil(bound))));
    }
  }
  return margin;
}

// HOST PAGE VIEW
mtr::HostTenant host_of(const mtr::TenantCfg& c, bool enabled, bool live, bool egr_busy) {
  mtr::HostTenant h;
  h.enabled = enabled;
  h.live = live;
  h.egr_busy = egr_busy;
  h.rsv = c.rsv;
  h.rate = c.rate;
  h.aing_base = c.aing_base;
  h.aing_size = c.aing_size;
  h.ling_base = c.ling_base;
  h.ling_size = c.ling_size;
  h.egr_base = c.egr_base;
  h.egr_size = c.egr_size;
  h.cmem_base = c.cmem_base;
  h.cmem_limit = c.cmem_limit;
  return h;
}

std::vector<mtr::HostTenant> host_view(const Bench& b, unsigned enabled, unsigned live, unsigned egr_busy) {
  std::vector<mtr::HostTenant> v;
  for (int t = 0; t < kTen; ++t) {
    v.push_back(host_of(b.cfg[t], (enabled >> t) & 1, (live >> t) & 1, (egr_busy >> t) & 1));
  }
  return v;
}

mtr::HostReg host_reg_of(uint32_t reg) { return mtr::HostReg((reg - kHostCmemBase) / 4); }

std::vector<int> quanta_of(const Bench& b, unsigned counted) {
  return mtr::host_quanta(host_view(b, counted, 0));
}

// Both rings of every tenant of mask at the smallest size the ring check takes among the
// tenants of mask, or at least floor, laid out one after the other.
void size_rings(Multi& m, unsigned mask, const int floor[kTen]) {
  const std::vector<int> q = quanta_of(m.b, mask);
  int sum_q = 0;
  for (int v : q) sum_q += v;
  int n = 0;
  for (unsigned v = mask; v; v &= v - 1) ++n;
  int base = 0;
  for (int t = 0; t < kTen; ++t) {
    if (!((mask >> t) & 1)) continue;
    mtr::TenantCfg& c = m.b.cfg[t];
    const int need = std::max(mtr::ring_need(m.b.sz, c.rate, q[size_t(t)], sum_q, n), floor ? floor[t] : 0);
    c.aing_base = base;
    c.aing_size = need;
    c.ling_base = base;
    c.ling_size = need;
    base += need;
  }
  if (base > m.b.sz.aing_depth()) m.env.fatal("the rings need " + std::to_string(base) + " vectors, more than the " + std::to_string(m.b.sz.aing_depth()) + " of the build");
}

// Reset, host pages with rings at the size the model's ring check asks for (or floor), an
// enable that the model's host check must accept, and one commit for every tenant of mask.
void bring_up_checked(Multi& m, unsigned mask, int sym, const std::function<void(int, mtr::TenantCfg&)>& tweak,
                      const int floor[kTen]) {
  Env& env = m.env;
  m.tenants = mask;
  env.watchdog_cycles = 60000;
  m.b.reset();
  for (int t = 0; t < kTen; ++t) {
    env.sink.packets[t].clear();
    env.sink.hold_credits[t] = false;
  }
  m.b.start_strobes(sym);
  env.set_symbol_cycles(400);
  m.configure(mask, sym, tweak);
  size_rings(m, mask, floor);
  const mtr::HostVerdict v = mtr::host_check(m.b.sz, host_view(m.b, mask, 0), sym);
  if (!v.ok) env.fatal("the model's host check refuses the test's own configuration: " + v.why);
  for (int t = 0; t < kTen; ++t) {
    if ((mask >> t) & 1) m.b.setup_host(t);
  }
  const ApbResult r = env.apb(true, kHostTenEn, mask);
  if (r.slverr || env.read(kHostTenEn) != mask) {
    for (uint32_t e : m.b.read_host_error_log()) env.note("host error log " + hex32(e));
    env.fatal("TEN_EN " + hex32(mask) + " refused, the model's host check accepts it");
  }
  int last = -1;
  for (int t = 0; t < kTen; ++t) {
    if ((mask >> t) & 1) last = t;
  }
  for (int t = 0; t < kTen; ++t) {
    if (((mask >> t) & 1) && t != last) m.b.write_config(t);
  }
  m.b.commit_and_wait(last);
  env.set_symbol_cycles(sym);
  env.strobe_in(sym);
}

// OBSERVATION
void start_logs(Env& env) {
  choice_log().env = &env;
  choice_log().choices.clear();
  array_log().env = &env;
  array_log().events.clear();
  drain_log().env = &env;
  drain_log().events.clear();
}

void stop_logs() {
  choice_log().env = nullptr;
  array_log().env = nullptr;
  drain_log().env = nullptr;
}

void Feeder::step() {
  const RingLevels& levels = ring_levels();
  for (int t = 0; t < kTen; ++t) {
    if (next_job_[t] >= jobs_[t].size() || target_[t] <= 0 || m_.env.cycle() < from_[t]) continue;
    const Stream& s = *jobs_[t][next_job_[t]];
    if (m_.env.cycle() < not_before_[t][next_job_[t]]) continue;
    if (next_job_[t] >= 2) {
      // the job binds once the one two places ahead has ended, a few cycles after its last beat
      const LlrPacket* ahead = m_.packet_of(t, size_t(jobs_[t][next_job_[t] - 2]->order));
      if (ahead == nullptr || ahead->last_cycle + 32 > m_.env.cycle()) continue;
    }
    uint64_t accepted = 0;
    for (const Stream* j : jobs_[t]) accepted += j->accepted.size();
    if (levels.level[t][0] + int(sent_[t] - accepted) >= target_[t]) continue;
    if (rate_[t] > 0.0) {
      tokens_[t] = std::min(tokens_[t] + rate_[t], 2.0);
      if (tokens_[t] < 1.0) continue;
      tokens_[t] -= 1.0;
    }
    const size_t k = next_vec_[t];
    AntVector v;
    v.tenant = t;
    v.slot = s.job.desc.slot;
    v.symbol = s.job.desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == s.job.y.size();
    for (int a = 0; a < m_.b.sz.ant; ++a) {
      v.ant[a].i = int16_t(s.job.y[k][size_t(a)].re);
      v.ant[a].q = int16_t(s.job.y[k][size_t(a)].im);
    }
    m_.env.ant.push_at(v, m_.env.cycle());
    ++sent_[t];
    if (++next_vec_[t] == s.job.y.size()) {
      next_vec_[t] = 0;
      ++next_job_[t];
      if (next_job_[t] == jobs_[t].size()) done_at_[t] = m_.env.cycle();
    }
  }
}

// DRAIN TURNS
std::vector<uint64_t> drain_turns(int t, const std::vector<Choice>& choices) {
  std::vector<uint64_t> turns;
  for (const Choice& c : choices) {
    if (c.tenant == t && c.drain) turns.push_back(c.cycle);
  }
  return turns;
}

DrainWaits check_drain_waits(Env& env, const std::string& what, const std::vector<AdmmBatch>& batches, int t,
                             const std::vector<int>& quanta, bool quiet) {
  const mtr::Sizes sz = build_sizes();
  DrainWaits r;
  r.margin = 1 << 30;
  for (const AdmmBatch& b : batches) {
    if (b.tenant != t || b.dropped) continue;
    if (b.last_tile == 0 || b.last_out == 0) {
      env.fail(what + ": an ADMM batch of tenant " + std::to_string(t) + " started at cycle " + std::to_string(b.start) +
               " did not drain");
      continue;
    }
    const int64_t wait = int64_t(b.last_out) - int64_t(b.last_tile);
    const uint64_t bound = mtr::drain_wait_bound(sz, quanta, size_t(t), b.nvec);
    ++r.batches;
    if (wait > r.longest) {
      r.longest = wait;
      r.bound = bound;
    }
    r.margin = std::min(r.margin, int64_t(bound) - wait);
    if (wait > int64_t(bound)) {
      env.fail(what + ": the ADMM batch of tenant " + std::to_string(t) + " whose last tile op issued at cycle " +
               std::to_string(b.last_tile) + " drained its last vector " + std::to_string(wait) +
               " cycles later, the drain bound is " + std::to_string(bound));
    }
  }
  if (r.batches == 0) {
    env.fail(what + ": tenant " + std::to_string(t) + " drained no ADMM batch, the drain wait cannot be measured");
    r.margin = 0;
  }
  char buf[240];
  std::snprintf(buf, sizeof(buf), "%s%s %s: tenant %d drain wait %lld cycles at most over %d ADMM batches, bound %llu",
                quiet ? "" : "MEASURE ", env.test_name.c_str(), what.c_str(), t, (long long)r.longest, r.batches,
                (unsigned long long)r.bound);
  env.note(buf);
  return r;
}

// ADMISSION AGAINST THE MODEL

// The model's admission state of tenant t at the block's current slot and symbol.
void sync_time(Multi& m, mtr::AdmitState& st) {
  st.index = int64_t(m.env.strobe_count());
  st.slot = m.env.slot();
  st.sym = m.env.symbol();
}

// Push of a data job that must be admitted exactly when the model admits it. A job that the block
// admits is tracked and expected to end OK with the model's LLRs, whatever the model said, so a
// job admitted against the model also shows how it ends. Returns whether the block admitted it.
bool push_against_model(Multi& m, mtr::AdmitState& st, Stream& s, const std::string& what) {
  const int t = s.tenant;
  sync_time(m, st);
  mtr::AdmitState after = st;
  const int want = mtr::validate_push(m.b.sz, s.job.desc, m.b.cfg[t], m.b.host, after);
  const ApbResult r = m.b.push(t, s.job.desc);
  const bool admitted = !r.slverr;
  if (admitted != (want == mtr::VE_NONE)) {
    m.env.fail(what + ": the block " + (admitted ? "admits" : "refuses") + " the push, the model gives code " +
               std::to_string(want));
  }
  if (!admitted) {
    const std::vector<uint32_t> log = m.b.read_error_log(t);
    const uint32_t entry = mtr::error_entry(kElPush, want == mtr::VE_NONE ? mtr::VE_ADMIT : want, s.job.desc.tag, mtr::JOB_UL);
    if (std::find(log.begin(), log.end(), entry) == log.end()) {
      m.env.fail(what + ": no entry " + hex32(entry) + " in the error log after the refusal");
    }
  } else {
    m.track(&s);
    m.expect(s);
  }
  if (want == mtr::VE_NONE) st = after;
  return admitted;
}

// EST job pushed through the model's admission, so that its AUTO budget and bank count for the
// tenant's later AUTO jobs, then built and ended.
void run_est(Multi& m, mtr::AdmitState& st, int t, EstJob& est) {
  sync_time(m, st);
  const int key = st.admitted;
  const int want = mtr::validate_push(m.b.sz, est.desc, m.b.cfg[t], m.b.host, st);
  if (want != mtr::VE_NONE) m.env.fatal("the model refuses the EST job with code " + std::to_string(want));
  st.autos.est_claimed(key, m.banks[t].last);
  m.start_est(t, est, true);
  m.finish_est({{t, &est}}, 400000);
  st.autos.est_ended(key);
  st.queued = 0;
  st.unpopped = 0;
}

}  // namespace tb
