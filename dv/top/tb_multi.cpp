#include "tb_multi.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_plan.h"

namespace tb {

Multi::Multi(Env& e) : env(e), b(e) {
  env.ant.on_accept = [this](const AntVector& v, uint64_t cycle) {
    auto it = tracked_.find(key(v.tenant, v.slot, v.symbol));
    if (it == tracked_.end()) return;
    for (Stream* s : it->second) {
      if (s->accepted.size() < s->job.y.size() || s == it->second.back()) {
        s->accepted.push_back(cycle);
        break;
      }
    }
  };
}

void Multi::track(Stream* s) {
  std::vector<Stream*>& list = tracked_[key(s->tenant, s->job.desc.slot, s->job.desc.sym)];
  if (!several_per_symbol) list.clear();
  list.push_back(s);
}

// BRING-UP
void Multi::configure(unsigned mask, int sym_cycles, const std::function<void(int, mtr::TenantCfg&)>& tweak) {
  int count = 0;
  for (int t = 0; t < kTen; ++t) count += (mask >> t) & 1;
  int slot = 0;
  b.host.sym_cycles = uint16_t(sym_cycles);
  for (int t = 0; t < kTen; ++t) {
    if (!((mask >> t) & 1)) continue;
    b.default_tenant(t, 273, 1);
    mtr::TenantCfg& c = b.cfg[t];
    c.rho = uint32_t(noise_std * noise_std);
    c.llr_scale = 0x0040;
    c.rsv = uint16_t(sym_cycles / count);
    c.fbud = 80;
    const int cmem = b.sz.cmem_depth() / count;
    c.cmem_base = cmem * slot;
    c.cmem_limit = cmem * (slot + 1);
    c.aing_base = (2048 / count) * slot;
    c.aing_size = 2048 / count;
    c.ling_base = (2048 / count) * slot;
    c.ling_size = 2048 / count;
    c.egr_base = (4096 / count) * slot;
    c.egr_size = 4096 / count;
    if (tweak) tweak(t, c);
    ++slot;
  }
}

void Multi::bring_up(unsigned mask, int sym_cycles, const std::function<void(int, mtr::TenantCfg&)>& tweak) {
  tenants = mask;
  env.watchdog_cycles = 60000;
  b.reset();
  for (int t = 0; t < kTen; ++t) {
    env.sink.packets[t].clear();
    env.sink.hold_credits[t] = false;
  }
  b.start_strobes(sym_cycles);
  env.set_symbol_cycles(400);
  configure(mask, sym_cycles, tweak);
  for (int t = 0; t < kTen; ++t) {
    if ((mask >> t) & 1) b.setup_host(t);
  }

  // The test's settings must pass the model's host page, and the block must agree.
  const mtr::HostVerdict verdict = mtr::host_check(b.sz, host_tenants(b, mask), sym_cycles);
  if (!verdict.ok) env.fail("the model's host page refuses the test's settings: " + verdict.why);
  b.enable(mask);
  const uint32_t enabled = env.read(kHostTenEn);
  if (verdict.ok && enabled != mask) {
    for (uint32_t e : b.read_host_error_log()) env.note("host error log " + hex32(e));
    env.fail("TEN_EN " + hex32(enabled) + " after enabling " + hex32(mask) + ", which the model accepts");
  }
  if (!verdict.ok && enabled != 0) env.fail("TEN_EN " + hex32(enabled) + " after a write that the model refuses");
  int last = -1;
  for (int t = 0; t < kTen; ++t) {
    if ((mask >> t) & 1) last = t;
  }
  for (int t = 0; t < kTen; ++t) {
    if (((mask >> t) & 1) && t != last) b.write_config(t);
  }
  b.commit_and_wait(last);
  for (int t = 0; t < kTen; ++t) {
    if (((mask >> t) & 1) && (env.read(tenant_reg(t, kCommit)) & 1)) {
      env.fail("tenant " + std::to_string(t) + " commit pending after the slot strobe");
    }
  }
  env.set_symbol_cycles(sym_cycles);
  env.strobe_in(sym_cycles);
}

// JOBS
EstJob Multi::make_est(int t, int slot, int layers, unsigned mask, int prb0, int nprb, mtr::Rng& rng, int kind,
                       const std::function<void(EstJob&)>& modify) {
  mtr::Desc d;
  d.type = mtr::JOB_EST;
  d.tag = next_tag[t]++ & 0xFF;
  d.slot = slot & 0xFF;
  d.prb0 = prb0;
  d.nprb = nprb;
  d.mask = mask;
  d.layers = layers;
  d.kind = kind;
  EstJob job = b.make_est(t, d, 6000.0 / std::sqrt(double(layers)), &rng);
  if (modify) modify(job);
  int bank = banks[t].claim(d.slot, d, b.cfg[t].bundle);
  if (bank < 0) bank = 0;
  banks[t].ready(bank);
  job.bank = mtr::est_job(b.sz, d, b.cfg[t], job.h, mtr::BankTable::bank_base(b.cfg[t], bank));
  return job;
}

Stream Multi::make_ul(int t, const EstJob& est, int slot, int symbol, int prb0, int nprb, int mod, mtr::Rng& rng,
                      int iter) {
  Stream s;
  s.tenant = t;
  mtr::Desc d;
  d.type = mtr::JOB_UL;
  d.tag = next_tag[t]++ & 0xFF;
  d.slot = slot & 0xFF;
  d.sym = symbol;
  d.prb0 = prb0;
  d.nprb = nprb;
  d.mask = est.desc.mask;
  d.layers = est.desc.layers;
  d.kind = est.desc.kind;
  d.mod = mod;
  d.iter = iter;
  s.job = b.make_ul(t, d, est, noise_std, &rng);
  s.name = "tenant " + std::to_string(t) + " UL tag " + std::to_string(d.tag) + " slot " + std::to_string(slot & 0xFF) +
           " symbol " + std::to_string(symbol);
  return s;
}

bool Multi::start_est(int t, const EstJob& job, bool must) {
  ApbResult r = b.push(t, job.desc);
  if (r.slverr) {
    if (must) env.fail("EST push of tenant " + std::to_string(t) + " refused");
    return false;
  }
  b.expect_completion(t, mtr::completion_entry(job.desc.tag, mtr::ST_OK, mtr::JOB_EST, job.bank.floored),
                      "EST tenant " + std::to_string(t) + " tag " + std::to_string(job.desc.tag));
  for (int k = 0; k < 200; ++k) {
    if ((env.read(tenant_reg(t, kStatus)) >> 10) & 1) {
      b.send_est(t, job);
      return true;
    }
    env.step(20);
  }
  if (must) env.fail("EST job of tenant " + std::to_string(t) + " not active");
  return false;
}

void Multi::finish_est(const std::vector<std::pair<int, EstJob*>>& jobs, uint64_t max_cycles) {
  unsigned done = 0;
  for (auto& j : jobs) {
    if ((done >> j.first) & 1) continue;
    done |= 1u << j.first;
    b.check_completions(j.first, max_cycles);
  }
}

bool Multi::await_est(int t, uint64_t max_cycles) {
  return env.wait_until([&] { return ((env.read(tenant_reg(t, kStatus)) >> 10) & 1) == 0; }, max_cycles, "EST job done");
}

uint64_t Multi::schedule(const Stream& s, uint64_t start, double rate, size_t count) {
  std::vector<uint64_t> cycles;
  for (size_t k = 0; k < count && k < s.job.y.size(); ++k) cycles.push_back(start + uint64_t(double(k) / rate));
  schedule_at(s, cycles);
  return cycles.empty() ? start : cycles.back();
}

void Multi::schedule_at(const Stream& s, const std::vector<uint64_t>& cycles) {
  const size_t n = s.job.y.size();
  for (size_t k = 0; k < cycles.size() && k < n; ++k) {
    AntVector v;
    v.tenant = s.tenant;
    v.slot = s.job.desc.slot;
    v.symbol = s.job.desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == n;
    for (int a = 0; a < b.sz.ant; ++a) {
      v.ant[a].i = int16_t(s.job.y[k][a].re);
      v.ant[a].q = int16_t(s.job.y[k][a].im);
    }
    env.ant.push_at(v, cycles[k]);
  }
}

// SCOREBOARD
void Multi::expect(Stream& s) {
  s.order = expected_packets[s.tenant]++;
  b.expect_packet(s.tenant, s.name, s.job.expected, s.job.desc.layers, s.job.desc.mod);
  b.expect_completion(s.tenant, s.job.expected.completion, s.name);
}

int Multi::pop_all(int t) {
  int n = 0;
  while (n < 32 && env.read(tenant_reg(t, kCqHead)) != 0) ++n;
  return n;
}

const LlrPacket* Multi::packet_of(int t, size_t index) const {
  if (index >= b.received_log[t].size()) return nullptr;
  return &b.received_log[t][index];
}

int Multi::check_latency(const Stream& s, const LlrPacket& p, const mtr::LatencyAllowance& allow,
                         const std::string& tag) {
  if (s.accepted.size() != s.job.y.size()) {
    env.fail(tag + " " + s.name + ": " + std::to_string(s.accepted.size()) + " vectors accepted of " +
             std::to_string(s.job.y.size()));
    return 0;
  }
  std::vector<mtr::BatchBound> bound = mtr::ul_latency_bound(b.sz, s.job.desc, b.cfg[s.tenant], s.accepted, allow);
  int worst = 1 << 30;
  for (size_t k = 0; k < bound.size(); ++k) {
    const mtr::BatchBound& bb = bound[k];
    if (bb.last_beat >= int(p.beats.size())) continue;
    const uint64_t got = p.beats[size_t(bb.last_beat)].cycle;
    const int margin = int(int64_t(bb.out) - int64_t(got));
    worst = std::min(worst, margin);
    if (margin < 0) {
      char buf[256];
      std::snprintf(buf, sizeof(buf),
                    "%s %s: batch %zu (vectors %d to %d) last LLR at cycle %llu, %d cycles past the bound "
                    "(ready %llu, wait bound %u)",
                    tag.c_str(), s.name.c_str(), k, bb.first_vec, bb.first_vec + bb.nvec - 1, (unsigned long long)got,
                    -margin, (unsigned long long)bb.ready, allow.wait);
      env.fail(buf);
    }
  }
  return worst;
}

}  // namespace tb
