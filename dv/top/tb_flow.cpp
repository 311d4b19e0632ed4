#include "tb_flow.h"

#include <cmath>
#include <cstdio>

#include "tb_plan.h"

namespace tb {

// Keeps y = H s inside 16 bits for unit-energy symbols on every layer.
double layer_scale(int layers) { return 6000.0 / std::sqrt(double(layers)); }

void Flow::bring_up(int nprb, int bundle, const std::function<void(mtr::TenantCfg&)>& tweak,
                    bool with_reset) {
  env.watchdog_cycles = 60000;
  if (with_reset) b.reset();
  b.start_strobes(sym_cycles);
  env.set_symbol_cycles(400);
  b.default_tenant(t, nprb, bundle);
  b.cfg[t].rho = uint32_t(noise_std * noise_std);
  if (tweak) tweak(b.cfg[t]);
  b.setup_host(t);
  b.enable(1u << t);
  if (with_reset) {
    const mtr::HostVerdict verdict = mtr::host_check(b.sz, host_tenants(b, 1u << t), sym_cycles);
    if (!verdict.ok) env.fail("the model's host page refuses the test's settings: " + verdict.why);
    if (verdict.ok && env.read(kHostTenEn) != (1u << t)) env.fail("TEN_EN refused settings that the model accepts");
  }
  b.commit_and_wait(t);
  env.set_symbol_cycles(sym_cycles);
  env.strobe_in(sym_cycles);
  env.note("tenant " + std::to_string(t) + " committed in slot " + std::to_string(env.slot()));
}

void Flow::recommit() {
  b.write_config(t);
  env.advance_to((env.slot() + 1) & 0xFF, 0);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");
  env.strobe_in(sym_cycles);
}

// EST jobs build for the next slot, or the one after when the lead point of
// the next slot has already passed.
int Flow::est_target() const {
  return (env.slot() + (env.symbol() >= kSymsPerSlot - 1 ? 2 : 1)) & 0xFF;
}

EstJob Flow::est_push(int layers, unsigned mask, int prb0, int nprb, double scale,
                      const std::function<void(EstJob&)>& modify) {
  mtr::Desc d;
  d.type = mtr::JOB_EST;
  d.tag = next_tag++ & 0xFF;
  d.slot = est_target();
  d.sym = 0;
  d.prb0 = prb0;
  d.nprb = nprb;
  d.mask = mask;
  d.layers = layers;
  d.kind = mtr::KIND_MMSE;
  EstJob job = b.make_est(t, d, scale);
  if (modify) modify(job);
  job.bank = mtr::est_job(b.sz, d, b.cfg[t], job.h);
  if (b.push_ok(t, d)) ++admitted;
  if (!env.wait_until([&] { return (status() >> 10) & 1; }, 20000, "EST job active")) return job;
  return job;
}

bool Flow::wait_cq(unsigned count, uint64_t max_cycles) {
  return env.wait_until([&] { return (env.read(tenant_reg(t, kCqCount)) & 0x1F) >= count; }, max_cycles,
                        "completion entry");
}

bool Flow::est_finish(EstJob& job, int st) {
  int info = st == mtr::ST_OK ? job.bank.floored : 0;
  b.expect_completion(t, mtr::completion_entry(job.desc.tag, st, mtr::JOB_EST, info),
                      "EST tag " + std::to_string(job.desc.tag));
  bool ok = wait_cq(1, 200000);
  b.check_completions(t, 1000);
  if (st != mtr::ST_OK) return ok && !env.failed();
  ++completed_ok;

  // User ranking of the job, strongest layer first.
  uint32_t rank0 = env.read(tenant_reg(t, kRank0));
  uint32_t rank1 = env.read(tenant_reg(t, kRank1));
  uint64_t got = uint64_t(rank0) | (uint64_t(rank1) << 32);
  uint64_t want = 0;
  for (size_t r = 0; r < job.bank.rank.size() && r < 16; ++r) want |= uint64_t(job.bank.rank[r] & 0xF) << (4 * r);
  if (got != want) {
    char buf[96];
    std::snprintf(buf, sizeof(buf), "RANK1:RANK0 %016llx, expected %016llx", (unsigned long long)got,
                  (unsigned long long)want);
    env.fail("EST tag " + std::to_string(job.desc.tag) + " " + buf);
  }
  return ok && !env.failed();
}

EstJob Flow::est(int layers, unsigned mask, int prb0, int nprb, double scale,
                 const std::function<void(EstJob&)>& modify) {
  EstJob job = est_push(layers, mask, prb0, nprb, scale, modify);
  b.send_est(t, job);
  env.wait_until([&] { return env.est.idle(); }, 200000, "estimates accepted");
  uint64_t last_row = env.est.last_beat_cycle;
  est_finish(job);
  env.note("EST tag " + std::to_string(job.desc.tag) + ": " + std::to_string(job.h.size()) +
           " groups, done " + std::to_string(env.cycle() - last_row) + " cycles after the last row");
  return job;
}

std::vector<UlJob> Flow::make_round(const EstJob& est, const std::vector<UlSpec>& specs) {
  std::vector<UlJob> jobs;
  for (const UlSpec& s : specs) {
    mtr::Desc d;
    d.type = mtr::JOB_UL;
    d.tag = next_tag++ & 0xFF;
    d.slot = est.desc.slot;
    d.sym = s.symbol;
    d.prb0 = s.prb0;
    d.nprb = s.nprb;
    d.mask = est.desc.mask;
    d.layers = est.desc.layers;
    d.kind = mtr::KIND_MMSE;
    d.mod = s.mod;
    UlJob job = b.make_ul(t, d, est, noise_std);
    jobs.push_back(job);
  }
  return jobs;
}

void Flow::push_round(std::vector<UlJob>& jobs) {
  for (UlJob& j : jobs) {
    if (b.push_ok(t, j.desc)) ++admitted;
  }
}

// UL jobs of slot s bind from the lead point of the last symbol of slot s - 1.
void Flow::bind_instant(const EstJob& est) {
  int before = (est.desc.slot - 1) & 0xFF;
  if (!(env.slot() == est.desc.slot || (env.slot() == before && env.symbol() == kSymsPerSlot - 1))) {
    env.advance_to(before, kSymsPerSlot - 1);
  }
  env.strobe_in(sym_cycles);
}

// The next UL job takes vectors once it is the receiving job (STATUS bit 11).
// The previous receive ends two cycles after its last vector, so the poll
// starts well after that.
bool Flow::wait_receiving(uint64_t max_cycles) {
  env.step(16);
  return env.wait_until([&] { return (status() >> 11) & 1; }, max_cycles, "UL job receiving");
}

void Flow::send_round(std::vector<UlJob>& jobs, const std::function<void(size_t)>& between) {
  for (size_t k = 0; k < jobs.size(); ++k) {
    UlJob& j = jobs[k];
    std::string name = "UL tag " + std::to_string(j.desc.tag);
    b.expect_packet(t, name, j.expected, j.desc.layers, j.desc.mod);
    b.expect_completion(t, j.expected.completion, name);
    wait_receiving(200000);
    b.send_ul(t, j);
    env.wait_until([&] { b.check_packets(); return env.ant.idle(); }, 400000, "antenna vectors accepted");
    if (between) between(k);
  }
}

bool Flow::finish_round(uint64_t max_cycles) {
  bool ok = b.drain(max_cycles);
  unsigned want = unsigned(b.completions[t].size());
  wait_cq(want, 20000);
  for (const auto& c : b.completions[t]) {
    if (((c.first >> 8) & 0xF) == mtr::ST_OK) ++completed_ok;
  }
  b.check_completions(t, 1000);
  uint32_t done = counter(kCntDone);
  if (done != uint32_t(completed_ok)) {
    env.fail("CNT_DONE " + std::to_string(done) + ", expected " + std::to_string(completed_ok));
  }
  env.note("packets checked " + std::to_string(b.packets_checked) + ", LLRs " + std::to_string(b.llrs_checked));
  return ok && !env.failed();
}

void Flow::ul_round(const EstJob& est, const std::vector<UlSpec>& specs) {
  std::vector<UlJob> jobs = make_round(est, specs);
  push_round(jobs);
  bind_instant(est);
  send_round(jobs);
  finish_round();
}

}  // namespace tb
