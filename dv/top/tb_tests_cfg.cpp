#include <algorithm>
#include <cstdio>

#include "tb_plan.h"
#include "tb_probe.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kSym = 3000;
constexpr int kHold = 1000000;  // keeps the next strobe away until the test moves it

std::string num(long v) { return std::to_string(v); }

// Antenna vectors first to last - 1 of a stream, vector k no earlier than start + (k - first) / rate.
void schedule_range(Multi& m, const Stream& s, size_t first, size_t last, uint64_t start, double rate) {
  const size_t n = s.job.y.size();
  for (size_t k = first; k < last && k < n; ++k) {
    AntVector v;
    v.tenant = s.tenant;
    v.slot = s.job.desc.slot;
    v.symbol = s.job.desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == n;
    for (int a = 0; a < m.b.sz.ant; ++a) {
      v.ant[a].i = int16_t(s.job.y[k][size_t(a)].re);
      v.ant[a].q = int16_t(s.job.y[k][size_t(a)].im);
    }
    m.env.ant.push_at(v, start + uint64_t(double(k - first) / rate));
  }
}

// The same for the layer vectors of a DL stream.
void schedule_dl_range(Multi& m, const DlStream& s, size_t first, size_t last, uint64_t start, double rate) {
  const size_t n = s.job.s.size();
  for (size_t k = first; k < last && k < n; ++k) {
    LayVector v;
    v.tenant = s.tenant;
    v.slot = s.job.desc.slot;
    v.symbol = s.job.desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == n;
    for (int l = 0; l < kLay; ++l) {
      v.lay[l].i = int16_t(s.job.s[k][size_t(l)].re);
      v.lay[l].q = int16_t(s.job.s[k][size_t(l)].im);
    }
    m.env.lay.push_at(v, start + uint64_t(double(k - first) / rate));
  }
}

// Rows of one group of an EST job on est_s.
void send_group(Multi& m, int t, const EstJob& job, int g) {
  for (int a = 0; a < m.b.sz.ant; ++a) {
    EstRow r;
    r.tenant = t;
    r.slot = job.desc.slot;
    r.group = g;
    r.last = a == m.b.sz.ant - 1;
    for (int l = 0; l < m.b.sz.lay; ++l) {
      const mtr::CInt& c = job.h[size_t(g)][size_t(a * m.b.sz.lay + l)];
      r.lay[l].i = int16_t(c.re);
      r.lay[l].q = int16_t(c.im);
    }
    m.env.est.push(r);
  }
}

bool est_active(Multi& m, int t) { return (m.env.read(tenant_reg(t, kStatus)) >> 10) & 1; }

// Push of an EST job whose entry the caller expects, then the wait for its start.
void push_est_started(Multi& m, int t, const EstJob& job) {
  m.b.push_ok(t, job.desc);
  m.env.wait_until([&] { return est_active(m, t); }, 4000, "EST job start");
}

// Slot strobe in the next cycle; the symbol in progress must be the last of its slot.
void slot_strobe_now(Multi& m) {
  if (m.env.symbol() != kSymsPerSlot - 1) m.env.fail("the forced strobe is not a slot strobe");
  const int slot = m.env.slot();
  m.env.strobe_in(1);
  m.env.wait_until([&] { return m.env.slot() != slot; }, 10, "forced slot strobe");
  m.env.strobe_in(kSym);
}

// Commit of the shadow settings of t at the strobe the test forces next.
void request_commit(Multi& m, int t) {
  m.b.write_config(t);
  if (!(m.env.read(tenant_reg(t, kCommit)) & 1)) m.env.fail("COMMIT does not read one before the strobe");
}

void check_committed(Multi& m, int t) {
  if (m.env.read(tenant_reg(t, kCommit)) & 1) m.env.fail("COMMIT still set after the forced slot strobe");
}

// Group whose first row is accepted after the strobe: est_s rows seen so far over ANT.
int groups_sent(Multi& m, uint64_t rows_before) { return int((m.env.est.sent - rows_before) / uint64_t(m.b.sz.ant)); }

bool same_beats(const std::vector<mtr::DlBeat>& a, const std::vector<mtr::DlBeat>& b) { return a == b; }
bool same_beats(const std::vector<mtr::Beat>& a, const std::vector<mtr::Beat>& b) { return a == b; }

// What a design that sampled per batch would give: batches before first_new take the old
// configuration, the rest the new one. The model samples per job, so the result is spliced.
mtr::UlResult ul_split(const mtr::Sizes& sz, const UlJob& j, const mtr::TenantCfg& old_cfg, const mtr::TenantCfg& new_cfg,
                       const mtr::Bank& bank, int t, size_t first_new) {
  const mtr::UlResult a = mtr::ul_job(sz, j.desc, old_cfg, bank, j.y, t);
  const mtr::UlResult b = mtr::ul_job(sz, j.desc, new_cfg, bank, j.y, t);
  mtr::TenantCfg grid = old_cfg;
  grid.bundle = bank.bundle;
  const std::vector<mtr::Batch> list = mtr::job_batch_list(j.desc, grid);
  mtr::UlResult r = a;
  for (size_t k = first_new; k < list.size(); ++k) {
    for (int i = list[k].first_vec; i < list[k].first_vec + list[k].nvec; ++i) {
      r.llrs[size_t(i)] = b.llrs[size_t(i)];
      r.x[size_t(i)] = b.x[size_t(i)];
    }
  }
  r.beats = mtr::pack_llrs(sz, t, r.llrs, mtr::ST_OK);
  return r;
}

mtr::DlResult dl_split(const mtr::Sizes& sz, const DlJob& j, const mtr::TenantCfg& old_cfg, const mtr::TenantCfg& new_cfg,
                       const mtr::Bank& bank, int t, size_t first_new) {
  const mtr::DlResult a = mtr::dl_job(sz, j.desc, old_cfg, bank, j.s, t);
  const mtr::DlResult b = mtr::dl_job(sz, j.desc, new_cfg, bank, j.s, t);
  mtr::TenantCfg grid = old_cfg;
  grid.bundle = bank.bundle;
  const std::vector<mtr::Batch> list = mtr::job_batch_list(j.desc, grid);
  mtr::DlResult r = a;
  for (size_t k = first_new; k < list.size(); ++k) {
    for (int i = list[k].first_vec; i < list[k].first_vec + list[k].nvec; ++i) r.ant[size_t(i)] = b.ant[size_t(i)];
  }
  r.beats = mtr::dl_packet(sz, t, j.desc.slot, j.desc.sym, r.ant, mtr::ST_OK);
  return r;
}

// ZF SETTINGS COMMITTED IN THE MIDDLE OF A BUILD
// sigma^2 and P of a ZF tenant are changed in the shadow registers after its
// EST job has started and committed at a slot strobe forced once half of the
// estimates are in. Every group must use the values of the job start, which a
// DL job over the whole bank checks bit for bit. The model with the new values
// from the strobe on (both, sigma^2 only, P only) must give other DL samples,
// so a unit that read either setting after the start fails the test.
void test_cfg_commit_zf(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 48;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 26;
    c.dl_lead = 0;
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 47 + 1);
  const mtr::TenantCfg before = m.b.cfg[t];
  mtr::TenantCfg after = before;
  after.zf_sigma2 = 1u << 29;
  after.zf_power = 1u << 27;

  const int n = (env.slot() + 1) & 0xFF;
  env.advance_to(n, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const int target = (n + 2) & 0xFF;
  EstJob est = m.make_est(t, target, kLay, 0xF, 0, nprb, rng, mtr::KIND_ZF);
  const int bank_base = mtr::BankTable::bank_base(m.b.cfg[t], m.banks[t].last);
  const int groups = int(est.bank.records.size());
  m.b.expect_completion(t, mtr::completion_entry(est.desc.tag, mtr::ST_OK, mtr::JOB_EST, est.bank.floored), "ZF EST");
  push_est_started(m, t, est);
  m.b.cfg[t] = after;
  request_commit(m, t);
  const uint64_t rows_before = env.est.sent;
  m.b.send_est(t, est);
  env.wait_until([&] { return groups_sent(m, rows_before) >= groups / 2; }, uint64_t(groups) * 1000, "half of the estimates");
  const int first_after = groups_sent(m, rows_before) + 1;
  slot_strobe_now(m);
  check_committed(m, t);
  env.note("slot strobe with the new sigma^2 and P after " + num(first_after - 1) + " of " + num(groups) + " groups");
  m.finish_est({{t, &est}}, 200000);

  // DL job over every group, bound to the bank of the target slot.
  std::vector<DlStream> dl;
  dl.reserve(1);
  dl.push_back(make_dl(m, t, est, target, 1, 0, nprb, kLay, rng));
  DlStream& job = dl[0];

  // Models that read a setting after the job start.
  struct Variant {
    const char* what;
    bool sigma2;
    bool power;
  };
  const Variant variants[] = {{"sigma^2 and P", true, true}, {"sigma^2", true, false}, {"P", false, true}};
  for (const Variant& v : variants) {
    std::vector<mtr::TenantCfg> per_group(size_t(groups), before);
    for (int g = first_after; g < groups; ++g) {
      if (v.sigma2) per_group[size_t(g)].zf_sigma2 = after.zf_sigma2;
      if (v.power) per_group[size_t(g)].zf_power = after.zf_power;
    }
    const mtr::Bank late = mtr::est_job_groups(m.b.sz, est.desc, per_group, est.h, bank_base);
    const mtr::DlResult r = mtr::dl_job(m.b.sz, job.job.desc, before, late, job.job.s, t);
    if (same_beats(r.beats, job.job.expected.beats)) {
      env.fail(std::string("a build reading ") + v.what + " after the strobe gives the same DL samples, the test cannot see it");
    }
  }

  expect_and_push(m, job);
  Cues cues;
  cues.dl(job, target, 0, 16, 0.5);
  cues.arm(m);
  env.advance_to((target - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(kSym);
  run_to_end(m, uint64_t(6) * kSym);
  env.on_strobe = nullptr;
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  env.note("DL packet of " + num(long(job.job.expected.beats.size())) + " entries over " + num(groups) + " groups checked");
}

// AUTO SETTINGS COMMITTED IN THE MIDDLE OF A BUILD
// The same for an AUTO bank: noise variance, pivot floor, AUTO threshold and
// ADMM budget change at a strobe between two groups. The ill-conditioned
// groups lie after the strobe, so a late threshold or budget changes their
// kind, and a late rho or floor changes their records. UL jobs over the whole
// bank check the LLRs bit for bit, and each late read must change them.
void test_cfg_commit_auto(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 32;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.admm_budget = 3;
    c.auto_thr = 20 * c.rho;
    c.floor = 4 * c.rho;
    c.ul_deadline = uint16_t(2 * kSym);
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 53 + 1);
  const mtr::TenantCfg before = m.b.cfg[t];
  mtr::TenantCfg after = before;
  after.rho = before.rho * 3;
  after.floor = before.floor * 16;
  after.auto_thr = 0;
  after.admm_budget = 1;

  const int n = (env.slot() + 1) & 0xFF;
  env.advance_to(n, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const int target = (n + 2) & 0xFF;
  const std::vector<int> twins = {1, 4, 5, 6};
  EstJob est = m.make_est(t, target, capped_layers(4), 0xF, 0, nprb, rng, mtr::KIND_AUTO, [&](EstJob& j) {
    for (int g : twins) j.h[size_t(g)] = m.b.identical_users(j.h[size_t(g)], 0, 1);
  });
  const int bank_base = mtr::BankTable::bank_base(m.b.cfg[t], m.banks[t].last);
  const int groups = int(est.bank.records.size());
  m.b.expect_completion(t, mtr::completion_entry(est.desc.tag, mtr::ST_OK, mtr::JOB_EST, est.bank.floored), "AUTO EST");
  push_est_started(m, t, est);
  m.b.cfg[t] = after;
  request_commit(m, t);
  // Groups 0 to 2 before the strobe, the rest after it.
  const int first_after = 3;
  const uint64_t rows_before = env.est.sent;
  for (int g = 0; g < first_after; ++g) send_group(m, t, est, g);
  env.wait_until([&] { return groups_sent(m, rows_before) >= first_after; }, 20000, "first groups");
  env.step(20);
  slot_strobe_now(m);
  check_committed(m, t);
  for (int g = first_after; g < groups; ++g) send_group(m, t, est, g);
  m.finish_est({{t, &est}}, 200000);
  int admm = 0;
  for (bool a : est.bank.admm) admm += a;
  env.note("AUTO bank of " + num(groups) + " groups, " + num(admm) + " built as ADMM with the settings of the job start");
  uint32_t count_mmse = 0, count_admm = 0;
  for (int bank = 0; bank < 2; ++bank) {
    count_mmse += env.read(tenant_reg(t, kCntAutoMmse + 8 * uint32_t(bank)));
    count_admm += env.read(tenant_reg(t, kCntAutoAdmm + 8 * uint32_t(bank)));
  }
  if (count_admm != uint32_t(admm) || count_mmse != uint32_t(groups - admm)) {
    env.fail("CNT_AUTO_MMSE " + num(count_mmse) + " and CNT_AUTO_ADMM " + num(count_admm) + ", expected " +
             num(groups - admm) + " and " + num(admm));
  }

  std::vector<Stream> jobs;
  jobs.reserve(2);
  Cues cues;
  for (int k = 0; k < 2; ++k) {
    jobs.push_back(m.make_ul(t, est, target, k, 0, nprb, k == 0 ? mtr::MOD_QAM16 : mtr::MOD_QPSK, rng, 3));
    cues.ul(jobs.back(), target, k, 16, 0.5);
  }

  // Models that read one setting after the job start.
  struct Variant {
    const char* what;
    void (*apply)(mtr::TenantCfg&, const mtr::TenantCfg&);
  };
  const Variant variants[] = {
      {"every setting", [](mtr::TenantCfg& c, const mtr::TenantCfg& a) { c = a; }},
      {"CFG_RHO", [](mtr::TenantCfg& c, const mtr::TenantCfg& a) { c.rho = a.rho; }},
      {"CFG_FLOOR", [](mtr::TenantCfg& c, const mtr::TenantCfg& a) { c.floor = a.floor; }},
      {"CFG_AUTO_THR", [](mtr::TenantCfg& c, const mtr::TenantCfg& a) { c.auto_thr = a.auto_thr; }},
      {"CFG_ADMM_BUDGET", [](mtr::TenantCfg& c, const mtr::TenantCfg& a) { c.admm_budget = a.admm_budget; }},
  };
  for (const Variant& v : variants) {
    std::vector<mtr::TenantCfg> per_group(size_t(groups), before);
    for (int g = first_after; g < groups; ++g) v.apply(per_group[size_t(g)], after);
    // the side area stays the one admitted at push
    for (mtr::TenantCfg& c : per_group) c.admm_budget = std::min(c.admm_budget, before.admm_budget);
    const mtr::Bank late = mtr::est_job_groups(m.b.sz, est.desc, per_group, est.h, bank_base);
    bool differs = false;
    for (const Stream& s : jobs) {
      const mtr::UlResult r = mtr::ul_job(m.b.sz, s.job.desc, before, late, s.job.y, t);
      differs = differs || !same_beats(r.beats, s.job.expected.beats);
    }
    if (!differs) env.fail(std::string("a build reading ") + v.what + " after the strobe gives the same LLRs, the test cannot see it");
  }

  for (Stream& s : jobs) expect_and_push(m, s);
  cues.arm(m);
  env.advance_to((target - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(kSym);
  run_to_end(m, uint64_t(8) * kSym);
  env.on_strobe = nullptr;
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  for (const Stream& s : jobs) {
    const LlrPacket* p = m.packet_of(t, size_t(s.order));
    if (p) check_box(m, s, est, *p);
  }
}

// LLR SCALE AND DL GAINS COMMITTED IN THE MIDDLE OF A JOB
// Each is sampled once per job: the LLR scale when the job's first header
// reaches the demapper, the DL gains when the job's first vector reaches
// mtr_dlout. The slot strobe is forced once the first output of batch 1 is
// seen, so it falls inside that batch, and the later batches arrive after a
// gap. Every batch must use the old value. The split a design that sampled per
// batch would give (batches 0 and 1 old, the rest new) must differ.
void test_cfg_commit_batch(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 16;
  const uint32_t gain_after = 0x00007000u;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xB;
    c.nprb = nprb;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.llr_scale = 0x0040;
    c.ul_deadline = uint16_t(2 * kSym);
    c.dl_gain.assign(size_t(kAnt), 0x00004000u);
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 59 + 1);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  const int s3 = (s2 + 1) & 0xFF;
  EstJob mmse = m.make_est(t, s1, kLay, 0xF, 0, nprb, rng);
  m.start_est(t, mmse, true);
  m.finish_est({{t, &mmse}}, 100000);
  const int batch = 48;
  const size_t split = 2 * size_t(batch);
  const uint64_t gap = 1500;

  // UL job of symbol 13 of slot s1 across the strobe of the next slot.
  {
    const mtr::TenantCfg before = m.b.cfg[t];
    mtr::TenantCfg after = before;
    after.llr_scale = 0x0011;
    std::vector<Stream> ul;
    ul.reserve(1);
    ul.push_back(m.make_ul(t, mmse, s1, kSymsPerSlot - 1, 0, nprb, mtr::MOD_QAM64, rng));
    Stream& job = ul[0];
    job.job.expected = mtr::ul_job(m.b.sz, job.job.desc, before, mmse.bank, job.job.y, t);
    const mtr::UlResult split2 = ul_split(m.b.sz, job.job, before, after, mmse.bank, t, 2);
    const mtr::UlResult split1 = ul_split(m.b.sz, job.job, before, after, mmse.bank, t, 1);
    if (same_beats(split2.beats, job.job.expected.beats) || same_beats(split1.beats, job.job.expected.beats)) {
      env.fail("the LLR scales chosen give the same LLRs for other batch splits, the test cannot see a wrong one");
    }
    expect_and_push(m, job);
    env.advance_to(s1, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    // The shadow writes take hundreds of cycles at full size, so they go before the vectors.
    m.b.cfg[t] = after;
    request_commit(m, t);
    const uint64_t start = env.cycle() + 16;
    schedule_range(m, job, 0, split, start, 1.0);
    schedule_range(m, job, split, job.job.y.size(), start + gap, 1.0);
    // First beat that holds an LLR of batch 1.
    const int bits = job.job.desc.layers * mtr::mod_bits(job.job.desc.mod) * 6;
    const uint64_t beat_of_batch1 = uint64_t(batch) * uint64_t(bits) / uint64_t(m.b.sz.llr_beat_w());
    const uint64_t beats_before = env.sink.beats;
    env.wait_until([&] { return env.sink.beats > beats_before + beat_of_batch1; }, gap, "first LLR beat of batch 1");
    if (env.cycle() + 100 > start + gap) env.fail("batch 1 left llr_m too late for the gap before batch 2");
    slot_strobe_now(m);
    check_committed(m, t);
    env.note("LLR scale committed after beat " + num(long(env.sink.beats - beats_before)) + " of the UL packet, " +
             num(long(env.cycle() - start)) + " cycles after its first vector");
    run_to_end(m, uint64_t(4) * kSym);
    m.b.check_completions(t, 20000);
  }

  // DL job of symbol 1 of slot s3 across the strobe of s3.
  EstJob zf = m.make_est(t, s3, kLay, 0xF, 0, nprb, rng, mtr::KIND_ZF);
  m.start_est(t, zf, true);
  m.finish_est({{t, &zf}}, 100000);
  {
    const mtr::TenantCfg before = m.b.cfg[t];
    mtr::TenantCfg after = before;
    for (int a = 0; a < kAnt; a += 3) after.dl_gain[size_t(a)] = gain_after;
    std::vector<DlStream> dl;
    dl.reserve(1);
    dl.push_back(make_dl(m, t, zf, s3, 1, 0, nprb, kLay, rng));
    DlStream& job = dl[0];
    job.job.expected = mtr::dl_job(m.b.sz, job.job.desc, before, zf.bank, job.job.s, t);
    const mtr::DlResult split2 = dl_split(m.b.sz, job.job, before, after, zf.bank, t, 2);
    const mtr::DlResult split1 = dl_split(m.b.sz, job.job, before, after, zf.bank, t, 1);
    if (same_beats(split2.beats, job.job.expected.beats) || same_beats(split1.beats, job.job.expected.beats)) {
      env.fail("the DL gains chosen give the same samples for other batch splits, the test cannot see a wrong one");
    }
    expect_and_push(m, job);
    env.advance_to(s2, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    request_commit(m, t);
    const uint64_t start = env.cycle() + 16;
    schedule_dl_range(m, job, 0, split, start, 1.0);
    schedule_dl_range(m, job, split, job.job.s.size(), start + gap, 1.0);
    const uint64_t entries_before = env.dl.tenant_entries[t];
    // The copy of the bring-up commit is still pending and the job takes the shadow gains at its
    // first vector, so the new gains are written once that vector is through mtr_dlout.
    env.wait_until([&] { return env.dl.tenant_entries[t] > entries_before; }, gap, "first DL entry of batch 0");
    for (int a = 0; a < kAnt; a += 3) env.write(tenant_reg(t, kDlGain + 4 * uint32_t(a)), gain_after);
    m.b.cfg[t] = after;
    env.wait_until([&] { return env.dl.tenant_entries[t] > entries_before + uint64_t(batch); }, gap,
                   "first DL entry of batch 1");
    if (env.cycle() + 100 > start + gap) env.fail("batch 1 left dl_ant_m too late for the gap before batch 2");
    slot_strobe_now(m);
    check_committed(m, t);
    env.note("DL gains committed after entry " + num(long(env.dl.tenant_entries[t] - entries_before)) + " of the DL packet, " +
             num(long(env.cycle() - start)) + " cycles after its first vector");
    run_to_end(m, uint64_t(4) * kSym);
    m.b.check_completions(t, 20000);

    // Power report and clips from the vectors with the job's gains.
    mtr::DlOut model(m.b.sz);
    std::vector<uint32_t> gains;
    for (int a = 0; a < m.b.sz.ant; ++a) gains.push_back(mtr::dl_gain(before, a));
    const size_t total = size_t(job.job.desc.nvec());
    for (size_t i = 0; i < total; ++i) model.step(t, job.jid, i == 0, i + 1 == total, job.job.expected.precoded[i], gains);
    m.b.check_dl_registers(t, model, "DL job across the gain commit");
  }

  // ADMM job of symbol 13 of slot s4: the scale of the job is the one at its
  // first header, also for the batches whose headers follow the strobe.
  const int s4 = (s3 + 1) & 0xFF;
  EstJob admm = m.make_est(t, s4, kLay, 0xF, 0, nprb, rng, mtr::KIND_ADMM);
  m.start_est(t, admm, true);
  m.finish_est({{t, &admm}}, 100000);
  {
    const mtr::TenantCfg before = m.b.cfg[t];
    mtr::TenantCfg after = before;
    after.llr_scale = 0x0050;
    std::vector<Stream> ul;
    ul.reserve(1);
    ul.push_back(m.make_ul(t, admm, s4, kSymsPerSlot - 1, 0, nprb, mtr::MOD_QAM16, rng, 3));
    Stream& job = ul[0];
    job.job.expected = mtr::ul_job(m.b.sz, job.job.desc, before, admm.bank, job.job.y, t);
    const mtr::UlResult split2 = ul_split(m.b.sz, job.job, before, after, admm.bank, t, 2);
    if (same_beats(split2.beats, job.job.expected.beats)) {
      env.fail("the LLR scales chosen give the same ADMM LLRs for another batch split, the test cannot see a wrong one");
    }
    expect_and_push(m, job);
    env.advance_to(s4, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    m.b.cfg[t] = after;
    request_commit(m, t);
    const uint64_t start = env.cycle() + 16;
    schedule_range(m, job, 0, split, start, 1.0);
    schedule_range(m, job, split, job.job.y.size(), start + gap, 1.0);
    const int bits = job.job.desc.layers * mtr::mod_bits(job.job.desc.mod) * 6;
    const uint64_t beat_of_batch1 = uint64_t(batch) * uint64_t(bits) / uint64_t(m.b.sz.llr_beat_w());
    const uint64_t beats_before = env.sink.beats;
    env.wait_until([&] { return env.sink.beats > beats_before + beat_of_batch1; }, gap, "first ADMM LLR beat of batch 1");
    if (env.cycle() + 100 > start + gap) env.fail("ADMM batch 1 left llr_m too late for the gap before batch 2");
    slot_strobe_now(m);
    check_committed(m, t);
    env.note("LLR scale committed after beat " + num(long(env.sink.beats - beats_before)) + " of the ADMM packet, " +
             num(long(env.cycle() - start)) + " cycles after its first vector");
    run_to_end(m, uint64_t(4) * kSym);
    m.b.check_completions(t, 20000);
    if (const LlrPacket* p = m.packet_of(t, size_t(job.order))) check_box(m, job, admm, *p);
  }
  check_clean(m, t);
}

// AUTO COUNTERS AND A SOFT RESET IN THE MIDDLE OF A BUILD
// Tenant A builds an AUTO bank and tenant B a one-group MMSE bank. On est_s
// B's group follows A's group 2, and A's later groups follow it at once.
// Groups leave the filter in order, so when B's completion is posted A's
// groups 0 to 2 are in cmem, and A is reset at that moment. Its group 3 can
// at most have finished its record in the few cycles between, and groups 4
// and later are dropped. The AUTO counters must count exactly the groups
// written, with the model's choice for each.
void test_cfg_auto_count_reset(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int nprb = 32;
  m.bring_up(0x3, kSym, [&](int u, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.admm_budget = u == A ? 3 : 0;
    c.auto_thr = 20 * c.rho;
    c.ul_deadline = uint16_t(2 * kSym);
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng_a(env.seed * 61 + 1), rng_b(env.seed * 61 + 2);
  env.write(tenant_reg(B, kIrqEnable), 1);
  const int target = (env.slot() + 1) & 0xFF;
  const std::vector<int> twins = {0, 2, 3, 5};
  EstJob est = m.make_est(A, target, capped_layers(4), 0xF, 0, nprb, rng_a, mtr::KIND_AUTO, [&](EstJob& j) {
    for (int g : twins) j.h[size_t(g)] = m.b.identical_users(j.h[size_t(g)], 0, 1);
  });
  EstJob marker = m.make_est(B, target, kLay, 0xF, 0, 2, rng_b);
  const int groups = int(est.bank.records.size());
  const int before_marker = 3;

  m.b.expect_completion(A, mtr::completion_entry(est.desc.tag, mtr::ST_RESET, mtr::JOB_EST, 0), "A AUTO EST (reset)");
  m.b.expect_completion(B, mtr::completion_entry(marker.desc.tag, mtr::ST_OK, mtr::JOB_EST, marker.bank.floored), "B marker EST");
  push_est_started(m, A, est);
  push_est_started(m, B, marker);
  for (int g = 0; g < before_marker; ++g) send_group(m, A, est, g);
  send_group(m, B, marker, 0);
  for (int g = before_marker; g < groups; ++g) send_group(m, A, est, g);
  env.wait_until([&] { return ((env.dut->irq_tenant >> B) & 1) != 0; }, 40000, "B's EST completion");
  env.est.drop_queued();
  const bool row_pending = !env.est.idle();
  env.write(kHostTenRst, 1u << A);
  m.banks[A].reset();
  const uint64_t reset_cycle = env.cycle();
  env.step(3000);
  m.b.check_completions(A, 20000);
  m.b.check_completions(B, 20000);

  uint32_t count_mmse = 0, count_admm = 0;
  for (int bank = 0; bank < 2; ++bank) {
    count_mmse += env.read(tenant_reg(A, kCntAutoMmse + 8 * uint32_t(bank)));
    count_admm += env.read(tenant_reg(A, kCntAutoAdmm + 8 * uint32_t(bank)));
  }
  const int counted = int(count_mmse + count_admm);
  env.note("reset at cycle " + num(long(reset_cycle)) + ": CNT_AUTO_MMSE " + num(count_mmse) + ", CNT_AUTO_ADMM " +
           num(count_admm));
  bool match = false;
  for (int written = before_marker; written <= before_marker + 1; ++written) {
    int want_admm = 0;
    for (int g = 0; g < written; ++g) want_admm += est.bank.admm[size_t(g)];
    if (counted == written && int(count_admm) == want_admm) match = true;
  }
  if (!match) {
    int admm3 = 0;
    for (int g = 0; g < before_marker; ++g) admm3 += est.bank.admm[size_t(g)];
    env.fail("AUTO counters " + num(count_mmse) + " MMSE and " + num(count_admm) + " ADMM after the reset, expected the " +
             num(before_marker) + " groups in cmem (" + num(before_marker - admm3) + " MMSE, " + num(admm3) +
             " ADMM) or one more");
  }
  // A row still presented at the write may be taken after the reset and count as a drop.
  if (!row_pending && env.read(tenant_reg(A, kCntEstDrop)) != 0) env.fail("tenant A counted EST drops for groups cut by its reset");

  // A clean AUTO build afterwards adds each of its groups once.
  const int next = (env.slot() + 1) & 0xFF;
  EstJob again = m.make_est(A, next, capped_layers(4), 0xF, 0, nprb, rng_a, mtr::KIND_AUTO, [&](EstJob& j) {
    for (int g : twins) j.h[size_t(g)] = m.b.identical_users(j.h[size_t(g)], 0, 1);
  });
  m.start_est(A, again, true);
  m.finish_est({{A, &again}}, 100000);
  uint32_t total_mmse = 0, total_admm = 0;
  for (int bank = 0; bank < 2; ++bank) {
    total_mmse += env.read(tenant_reg(A, kCntAutoMmse + 8 * uint32_t(bank)));
    total_admm += env.read(tenant_reg(A, kCntAutoAdmm + 8 * uint32_t(bank)));
  }
  int again_admm = 0;
  for (bool a : again.bank.admm) again_admm += a;
  const uint32_t want_mmse = count_mmse + uint32_t(int(again.bank.records.size()) - again_admm);
  const uint32_t want_admm = count_admm + uint32_t(again_admm);
  if (total_mmse != want_mmse || total_admm != want_admm) {
    env.fail("AUTO counters after a clean build " + num(total_mmse) + " MMSE and " + num(total_admm) + " ADMM, expected " +
             num(want_mmse) + " and " + num(want_admm));
  }
  check_clean(m, A, {mtr::ST_RESET});
  check_clean(m, B);
}

// ADMM BUDGET RAISED BETWEEN THE PUSH AND THE START OF AN AUTO JOB
// An AUTO job is pushed with a budget of one group while two UL jobs bound
// to the tenant's other bank wait for their vectors, so a third one waits at
// the head of the queue and holds the job back. A budget of every group is committed at the
// next slot strobe, before the job starts. The build must keep the budget of
// the push: the partition is sized so that a second side slot would land on
// the other bank, whose UL jobs run after the build. The model with the
// raised budget must give other LLRs and more ADMM groups.
void test_cfg_budget_push(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 32;
  const int budget = 1;
  int groups = 0;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.admm_budget = budget;
    c.auto_thr = 20 * c.rho;
    c.ul_deadline = 20000;
    // the AUTO bank fills its half exactly
    groups = nprb / c.prbs_per_group();
    const int half = groups * m.b.sz.rec_words() + budget * mtr::side_words(m.b.sz);
    c.cmem_limit = c.cmem_base + 2 * half;
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 67 + 1);
  const mtr::TenantCfg pushed = m.b.cfg[t];
  mtr::TenantCfg raised = pushed;
  raised.admm_budget = groups;

  // Bank 0 for slot n + 1, then the other bank (bank 1) for slot n + 2
  const int n = (env.slot() + 1) & 0xFF;
  env.advance_to(n, kSymsPerSlot - 3);
  env.strobe_in(kHold);
  EstJob first = m.make_est(t, (n + 1) & 0xFF, capped_layers(4), 0xF, 0, 4, rng);
  m.start_est(t, first, true);
  m.finish_est({{t, &first}}, 100000);
  const int other_slot = (n + 2) & 0xFF;
  const int other_prbs = 8;
  EstJob other = m.make_est(t, other_slot, capped_layers(4), 0xF, 0, other_prbs, rng);
  m.start_est(t, other, true);
  m.finish_est({{t, &other}}, 100000);

  // UL jobs on the other bank, the third one waiting for an active job to end
  env.advance_to((n + 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  std::vector<Stream> on_other;
  on_other.reserve(3);
  for (int k = 0; k < 3; ++k) {
    on_other.push_back(
        m.make_ul(t, other, other_slot, k, 0, other_prbs, k == 1 ? mtr::MOD_QAM16 : mtr::MOD_QPSK, rng));
  }
  for (Stream& s : on_other) expect_and_push(m, s);

  // AUTO job pushed with the small budget
  const int auto_slot = (n + 3) & 0xFF;
  const std::vector<int> twins = {1, 4, 5, 6};
  EstJob est = m.make_est(t, auto_slot, capped_layers(4), 0xF, 0, nprb, rng, mtr::KIND_AUTO, [&](EstJob& j) {
    for (int g : twins) j.h[size_t(g)] = m.b.identical_users(j.h[size_t(g)], 0, 1);
  });
  const int bank_base = mtr::BankTable::bank_base(pushed, m.banks[t].last);
  if (bank_base != pushed.cmem_base) env.fail("the AUTO job is not predicted in bank 0");
  m.b.expect_completion(t, mtr::completion_entry(est.desc.tag, mtr::ST_OK, mtr::JOB_EST, est.bank.floored), "AUTO EST");
  m.b.push_ok(t, est.desc);

  // Raised budget committed before the start
  m.b.cfg[t] = raised;
  request_commit(m, t);
  env.step(50);
  if (est_active(m, t)) env.fail("the AUTO job started before the commit");
  slot_strobe_now(m);
  check_committed(m, t);
  if (est_active(m, t)) env.fail("the AUTO job started before the commit");
  m.schedule(on_other[0], env.cycle() + 16, 0.5);
  env.wait_until([&] { return est_active(m, t); }, 20000, "AUTO EST start");
  m.b.send_est(t, est);
  m.await_est(t, 200000);

  // Model checks that make the test able to fail
  int admm = 0;
  for (bool a : est.bank.admm) admm += a;
  const mtr::Bank late = mtr::est_job(m.b.sz, est.desc, raised, est.h, bank_base);
  int late_admm = 0;
  for (bool a : late.admm) late_admm += a;
  env.note("AUTO bank of " + num(groups) + " groups: " + num(admm) + " ADMM with the budget of the push, " +
           num(late_admm) + " with the raised budget");
  if (admm > budget) env.fail("the model builds more ADMM groups than the budget of the push");
  if (late_admm <= budget) env.fail("the raised budget adds no ADMM group, the test cannot see it");

  uint32_t count_mmse = 0, count_admm = 0;
  for (int bank = 0; bank < 2; ++bank) {
    count_mmse += env.read(tenant_reg(t, kCntAutoMmse + 8 * uint32_t(bank)));
    count_admm += env.read(tenant_reg(t, kCntAutoAdmm + 8 * uint32_t(bank)));
  }
  if (count_admm != uint32_t(admm) || count_mmse != uint32_t(groups - admm)) {
    env.fail("CNT_AUTO_MMSE " + num(count_mmse) + " and CNT_AUTO_ADMM " + num(count_admm) + ", expected " +
             num(groups - admm) + " and " + num(admm));
  }

  // UL jobs on the AUTO bank
  std::vector<Stream> on_auto;
  on_auto.reserve(2);
  for (int k = 0; k < 2; ++k) {
    on_auto.push_back(m.make_ul(t, est, auto_slot, k, 0, nprb, k == 0 ? mtr::MOD_QAM16 : mtr::MOD_QPSK, rng, 3));
  }
  bool differs = false;
  for (const Stream& s : on_auto) {
    const mtr::UlResult r = mtr::ul_job(m.b.sz, s.job.desc, pushed, late, s.job.y, t);
    differs = differs || !same_beats(r.beats, s.job.expected.beats);
  }
  if (!differs) env.fail("a build with the raised budget gives the same LLRs, the test cannot see it");

  // Rest of the other bank's jobs, then the AUTO bank's
  uint64_t start = env.cycle() + 16;
  for (int k = 1; k < 3; ++k) start = m.schedule(on_other[size_t(k)], start, 0.5) + 4;
  run_to_end(m, uint64_t(4) * kSym);
  Cues cues;
  for (Stream& s : on_auto) expect_and_push(m, s);
  for (int k = 0; k < 2; ++k) cues.ul(on_auto[size_t(k)], auto_slot, k, 16, 0.5);
  cues.arm(m);
  env.advance_to((auto_slot - 1) & 0xFF, kSymsPerSlot - 1);
  env.strobe_in(kSym);
  run_to_end(m, uint64_t(8) * kSym);
  env.on_strobe = nullptr;
  m.b.check_completions(t, 20000);
  check_clean(m, t);
  for (const Stream& s : on_auto) {
    const LlrPacket* p = m.packet_of(t, size_t(s.order));
    if (p) check_box(m, s, est, *p);
  }
}

// SETTINGS KEPT PER JOB

constexpr uint64_t kMargin = 200;    // least distance of a planned arrival from a deadline
constexpr uint64_t kSettle = 400;    // cycles from a batch's last vector to its results

std::string cycles(uint64_t v) { return std::to_string(static_cast<unsigned long long>(v)); }

// Strobe in the given cycle, which must end the last symbol of a slot, then a symbol of kSym.
uint64_t slot_strobe_at(Multi& m, uint64_t cycle) {
  if (m.env.symbol() != kSymsPerSlot - 1) m.env.fail("the forced strobe is not a slot strobe");
  if (cycle <= m.env.cycle()) m.env.fail("the strobe planned for cycle " + cycles(cycle) + " is already past");
  const int slot = m.env.slot();
  m.env.strobe_in(int(cycle - m.env.cycle()));
  m.env.wait_until([&] { return m.env.slot() != slot; }, cycle - m.env.cycle() + 10, "planned slot strobe");
  m.env.strobe_in(kSym);
  return m.env.last_sym_stb();
}

// A job whose first head vectors are done by head_done and whose last vector arrives from tail
// (all in cycles after the strobe its deadline counts from) ends OK when its deadline follows
// the whole job, and with DEADLINE after its head when the deadline falls between the two.
// A plan within kMargin of the deadline cannot be predicted and fails the test.
bool cut_by(Env& env, uint64_t deadline, uint64_t head_done, uint64_t tail, uint64_t tail_done, const std::string& what) {
  if (tail_done + kMargin <= deadline) return false;
  if (head_done + kMargin <= deadline && deadline + kMargin <= tail) return true;
  env.fail(what + ": deadline at " + cycles(deadline) + " is too close to the plan (head " + cycles(head_done) + ", tail " +
           cycles(tail) + " to " + cycles(tail_done) + ")");
  return false;
}

// Expected packet and entry of an UL stream whose job ends at its deadline after head vectors.
void expect_ul_cut(Multi& m, Stream& s, const mtr::Bank& bank, const mtr::TenantCfg& cfg, size_t head) {
  std::vector<mtr::CVec> y(s.job.y.begin(), s.job.y.begin() + long(head));
  s.job.expected = mtr::ul_job(m.b.sz, s.job.desc, cfg, bank, y, s.tenant, mtr::ST_DEADLINE);
  s.name += " (deadline)";
}

void expect_dl_cut(Multi& m, DlStream& s, const mtr::Bank& bank, const mtr::TenantCfg& cfg, size_t head) {
  std::vector<mtr::CVec> v(s.job.s.begin(), s.job.s.begin() + long(head));
  s.job.expected = mtr::dl_job(m.b.sz, s.job.desc, cfg, bank, v, s.tenant, mtr::ST_DEADLINE);
  s.name += " (deadline)";
}

void check_aborts(Multi& m, int t, uint32_t want) {
  const uint32_t n = m.env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_DEADLINE));
  if (n != want) m.env.fail("tenant " + num(t) + ": CNT_ABORT_2 " + num(long(n)) + ", expected " + num(long(want)));
}

// UL DEADLINE COMMITTED WHILE JOBS OF THE TENANT RUN AND WAIT
// Tenant A commits a shorter UL deadline at a slot strobe that falls while
// its job of symbol 13 is receiving and its job of the next symbol 0 waits
// behind it. Both keep the deadline of their push and end OK, where the new
// deadline would cut them after their first two batches. A job pushed after
// the strobe has the new deadline and is cut. Tenant B streams beside A
// with its own deadline and must see exactly the model's packets.
void test_cfg_deadline_job(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int nprb = 16;
  const uint16_t slow = uint16_t(2 * kSym);
  const uint16_t fast = 2000;
  m.bring_up(0x3, kSym, [&](int, mtr::TenantCfg& c) {
    c.nprb = nprb;
    c.ul_deadline = slow;
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng_a(env.seed * 71 + 1), rng_b(env.seed * 71 + 2);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob ea = m.make_est(A, s1, kLay, 0xF, 0, nprb, rng_a);
  EstJob eb = m.make_est(B, s1, kLay, 0xF, 0, nprb, rng_b);
  m.start_est(A, ea, true);
  m.start_est(B, eb, true);
  m.finish_est({{A, &ea}, {B, &eb}}, 100000);

  const mtr::TenantCfg before = m.b.cfg[A];
  mtr::TenantCfg after = before;
  after.ul_deadline = fast;
  const mtr::JobSettings pushed_before = mtr::push_settings(before);
  const mtr::JobSettings pushed_after = mtr::push_settings(after);
  const size_t head = 96;
  const uint64_t rate_cycles = 2;  // A's vectors at 0.5 per cycle

  // Plan in cycles after each job's target strobe.
  struct Plan {
    uint64_t head_at;
    uint64_t tail_at;
  };
  const uint64_t commit_at = 1800;  // after the strobe of symbol 13
  const Plan running{400, 2300};
  const Plan queued{760, 2300};     // after the commit strobe, the target of the queued job
  const Plan later{16, 2300};
  const uint64_t vectors = uint64_t(12 * nprb);
  auto cut = [&](const Plan& p, const mtr::JobSettings& js, const std::string& what) {
    const uint64_t head_done = p.head_at + head * rate_cycles + kSettle;
    const uint64_t tail_done = p.tail_at + (vectors - head) * rate_cycles + kSettle;
    return cut_by(env, mtr::ul_deadline_cycle(0, js), head_done, p.tail_at, tail_done, what);
  };
  if (running.tail_at + (vectors - head) * rate_cycles >= commit_at + queued.head_at) env.fail("the queued job's vectors overlap");
  if (!cut(running, pushed_after, "running job, new deadline") || !cut(queued, pushed_after, "queued job, new deadline") ||
      cut(running, pushed_before, "running job") || cut(queued, pushed_before, "queued job")) {
    env.fail("the deadlines chosen do not separate the old and the new value, the test cannot see a wrong one");
  }
  if (commit_at + kMargin > mtr::ul_deadline_cycle(0, pushed_after)) env.fail("the commit is too close to the new deadline");

  std::vector<Stream> a_jobs, b_jobs;
  a_jobs.reserve(3);
  b_jobs.reserve(3);
  a_jobs.push_back(m.make_ul(A, ea, s1, kSymsPerSlot - 1, 0, nprb, mtr::MOD_QAM16, rng_a));
  a_jobs.push_back(m.make_ul(A, ea, s2, 0, 0, nprb, mtr::MOD_QPSK, rng_a));
  a_jobs.push_back(m.make_ul(A, ea, s2, 2, 0, nprb, mtr::MOD_QAM64, rng_a));
  b_jobs.push_back(m.make_ul(B, eb, s1, kSymsPerSlot - 1, 0, nprb, mtr::MOD_QAM64, rng_b));
  b_jobs.push_back(m.make_ul(B, eb, s2, 0, 0, nprb, mtr::MOD_QAM16, rng_b));
  b_jobs.push_back(m.make_ul(B, eb, s2, 2, 0, nprb, mtr::MOD_QPSK, rng_b));
  if (cut(later, pushed_after, "later job")) expect_ul_cut(m, a_jobs[2], ea.bank, before, head);
  if (!cut(later, pushed_after, "later job") || cut(later, pushed_before, "later job, old deadline")) {
    env.fail("the job pushed after the strobe is not told apart by its deadline");
  }

  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const uint64_t t13 = env.last_sym_stb();
  expect_and_push(m, a_jobs[0]);
  expect_and_push(m, a_jobs[1]);
  expect_and_push(m, b_jobs[0]);
  expect_and_push(m, b_jobs[1]);
  m.b.cfg[A] = after;
  request_commit(m, A);
  if (env.cycle() + 16 > t13 + running.head_at) env.fail("pushes and commit request took past the first vector");
  schedule_range(m, a_jobs[0], 0, head, t13 + running.head_at, 0.5);
  schedule_range(m, a_jobs[0], head, a_jobs[0].job.y.size(), t13 + running.tail_at, 0.5);
  m.schedule(b_jobs[0], t13 + running.head_at, 0.25);

  const uint64_t t0 = slot_strobe_at(m, t13 + commit_at);
  check_committed(m, A);
  env.note("UL deadline " + num(fast) + " committed " + cycles(t0 - t13) + " cycles after the strobe of symbol 13");
  schedule_range(m, a_jobs[1], 0, head, t0 + queued.head_at, 0.5);
  schedule_range(m, a_jobs[1], head, a_jobs[1].job.y.size(), t0 + queued.tail_at, 0.5);
  m.schedule(b_jobs[1], t0 + queued.head_at + 400, 0.25);
  expect_and_push(m, a_jobs[2]);
  expect_and_push(m, b_jobs[2]);
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot != s2 || symbol != 2) return;
    schedule_range(m, a_jobs[2], 0, head, cycle + later.head_at, 0.5);
    schedule_range(m, a_jobs[2], head, a_jobs[2].job.y.size(), cycle + later.tail_at, 0.5);
    m.schedule(b_jobs[2], cycle + later.head_at, 0.25);
  };
  run_to_end(m, uint64_t(8) * kSym);
  env.on_strobe = nullptr;
  env.step(3000);
  m.b.check_completions(A, 20000);
  m.b.check_completions(B, 20000);
  check_aborts(m, A, 1);
  check_aborts(m, B, 0);
  check_clean(m, A, {mtr::ST_DEADLINE});
  check_clean(m, B);
}

// DL LEAD COMMITTED WHILE JOBS OF THE TENANT RUN AND WAIT
// The same for CFG_DL_LEAD, which moves the deadline L(t) of a DL job. Tenant
// A commits a lead of 2000 cycles at the strobe of symbol 0 while its job of
// symbol 1 holds its first batch and its job of symbol 2 waits. Both keep the
// lead of zero and end OK, where the new lead would cut them after their first
// batch. A job pushed after the strobe has the new lead. Tenant B precodes
// beside A with a lead of zero and its packets must stay the model's.
void test_cfg_lead_job(Env& env) {
  Multi m(env);
  const int A = 0, B = 1;
  const int nprb = 16;
  const uint16_t lead = 2000;
  m.bring_up(0x3, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng_a(env.seed * 73 + 1), rng_b(env.seed * 73 + 2);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob za = m.make_est(A, s1, kLay, 0xF, 0, nprb, rng_a, mtr::KIND_ZF);
  EstJob zb = m.make_est(B, s1, kLay, 0xF, 0, nprb, rng_b, mtr::KIND_ZF);
  m.start_est(A, za, true);
  m.start_est(B, zb, true);
  m.finish_est({{A, &za}, {B, &zb}}, 100000);

  const mtr::TenantCfg before = m.b.cfg[A];
  mtr::TenantCfg after = before;
  after.dl_lead = lead;
  const mtr::JobSettings pushed_before = mtr::push_settings(before);
  const mtr::JobSettings pushed_after = mtr::push_settings(after);
  const uint16_t sym = uint16_t(kSym);
  const size_t head = 48;
  const uint64_t vectors = uint64_t(12 * nprb);

  // Plan in cycles after the strobe of t - 1 of each job; the running job's
  // first batch comes before that strobe, which is the commit.
  const uint64_t commit_at = 1000;  // after the strobe of symbol 13
  const uint64_t tail_at = 1500;
  auto cut = [&](uint64_t head_done, const mtr::JobSettings& js, const std::string& what) {
    const uint64_t tail_done = tail_at + (vectors - head) * 2 + kSettle;
    return cut_by(env, mtr::lead_point_cycle(0, uint64_t(sym), js, sym), head_done, tail_at, tail_done, what);
  };
  const uint64_t early_head = 16 + head * 2 + kSettle;
  if (!cut(early_head, pushed_after, "new lead") || cut(early_head, pushed_before, "old lead")) {
    env.fail("the leads chosen do not separate the old and the new value, the test cannot see a wrong one");
  }
  if (mtr::dl_charge_interval(10, pushed_before, sym) != mtr::dl_charge_interval(10, pushed_after, sym)) {
    env.fail("the leads chosen move the charge interval, which this test does not follow");
  }

  std::vector<DlStream> a_jobs, b_jobs;
  a_jobs.reserve(3);
  b_jobs.reserve(3);
  const int symbols[3] = {1, 2, 4};
  for (int k = 0; k < 3; ++k) {
    a_jobs.push_back(make_dl(m, A, za, s2, symbols[k], 0, nprb, kLay, rng_a));
    b_jobs.push_back(make_dl(m, B, zb, s2, symbols[k], 0, nprb, kLay, rng_b));
  }
  expect_dl_cut(m, a_jobs[2], za.bank, before, head);

  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const uint64_t t13 = env.last_sym_stb();
  for (int k = 0; k < 2; ++k) {
    expect_and_push(m, a_jobs[size_t(k)]);
    expect_and_push(m, b_jobs[size_t(k)]);
  }
  m.b.cfg[A] = after;
  request_commit(m, A);
  const uint64_t first_at = t13 + 400;
  if (env.cycle() + 16 > first_at) env.fail("pushes and commit request took past the first vector");
  schedule_dl_range(m, a_jobs[0], 0, head, first_at, 0.5);
  m.b.schedule_dl(B, b_jobs[0].job, first_at, 0.25);
  const uint64_t t0 = slot_strobe_at(m, t13 + commit_at);
  check_committed(m, A);
  env.note("DL lead " + num(lead) + " committed " + cycles(t0 - t13) + " cycles after the strobe of symbol 13");
  schedule_dl_range(m, a_jobs[0], head, a_jobs[0].job.s.size(), t0 + tail_at, 0.5);
  expect_and_push(m, a_jobs[2]);
  expect_and_push(m, b_jobs[2]);
  env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
    if (slot != s2) return;
    for (int k = 1; k < 3; ++k) {
      if (symbol + 1 != symbols[k]) continue;
      schedule_dl_range(m, a_jobs[size_t(k)], 0, head, cycle + 16, 0.5);
      schedule_dl_range(m, a_jobs[size_t(k)], head, a_jobs[size_t(k)].job.s.size(), cycle + tail_at, 0.5);
      m.b.schedule_dl(B, b_jobs[size_t(k)].job, cycle + 16, 0.25);
    }
  };
  run_to_end(m, uint64_t(10) * kSym);
  env.on_strobe = nullptr;
  env.step(3000);
  m.b.check_completions(A, 20000);
  m.b.check_completions(B, 20000);
  check_aborts(m, A, 1);
  check_aborts(m, B, 0);
  check_clean(m, A, {mtr::ST_DEADLINE});
  check_clean(m, B);
}

// LLR SCALE COMMITTED IN THE MIDDLE OF AN UL JOB
// The strobe is forced after the job's first header and before its last,
// which the probe on ap_dm_hdr_valid confirms. The whole job must keep the
// scale of its first header, and the next job, whose first header follows
// the strobe, must take the new one.
void test_cfg_llr_scale_job(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 16;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.nprb = nprb;
    c.llr_scale = 0x0040;
    c.ul_deadline = uint16_t(2 * kSym);
  });
  env.watchdog_cycles = 20 * kSym;
  InstantLog& probe = instant_log();
  probe.env = &env;
  probe.seen.clear();
  mtr::Rng rng(env.seed * 79 + 1);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob est = m.make_est(t, s1, kLay, 0xF, 0, nprb, rng);
  m.start_est(t, est, true);
  m.finish_est({{t, &est}}, 100000);
  const mtr::TenantCfg before = m.b.cfg[t];
  mtr::TenantCfg after = before;
  after.llr_scale = 0x0013;
  mtr::DemapScale demap(m.b.sz);

  std::vector<Stream> jobs;
  jobs.reserve(2);
  jobs.push_back(m.make_ul(t, est, s1, kSymsPerSlot - 1, 0, nprb, mtr::MOD_QAM64, rng));
  jobs.push_back(m.make_ul(t, est, s2, 1, 0, nprb, mtr::MOD_QAM16, rng));
  const size_t batches = mtr::job_batch_list(jobs[0].job.desc, before).size();
  const size_t split = 96;
  const uint64_t gap = 1500;

  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  mtr::TenantCfg job_cfg = before;
  job_cfg.llr_scale = demap.batch(t, true, before.llr_scale);
  jobs[0].job.expected = mtr::ul_job(m.b.sz, jobs[0].job.desc, job_cfg, est.bank, jobs[0].job.y, t);
  const mtr::UlResult split2 = ul_split(m.b.sz, jobs[0].job, before, after, est.bank, t, 2);
  if (same_beats(split2.beats, jobs[0].job.expected.beats)) env.fail("the LLR scales chosen give the same LLRs, the test cannot see a wrong one");
  expect_and_push(m, jobs[0]);
  m.b.cfg[t] = after;
  request_commit(m, t);
  const uint64_t start = env.cycle() + 16;
  schedule_range(m, jobs[0], 0, split, start, 1.0);
  schedule_range(m, jobs[0], split, jobs[0].job.y.size(), start + gap, 1.0);
  const int bits = jobs[0].job.desc.layers * mtr::mod_bits(jobs[0].job.desc.mod) * 6;
  const uint64_t beat_of_batch1 = uint64_t(48) * uint64_t(bits) / uint64_t(m.b.sz.llr_beat_w());
  const uint64_t beats_before = env.sink.beats;
  env.wait_until([&] { return env.sink.beats > beats_before + beat_of_batch1; }, gap, "first LLR beat of batch 1");
  const uint64_t t0 = slot_strobe_at(m, env.cycle() + 2);
  check_committed(m, t);

  // Next job with the new scale
  for (int k = 1; k < int(batches); ++k) demap.batch(t, false, after.llr_scale);
  job_cfg.llr_scale = demap.batch(t, true, after.llr_scale);
  jobs[1].job.expected = mtr::ul_job(m.b.sz, jobs[1].job.desc, job_cfg, est.bank, jobs[1].job.y, t);
  expect_and_push(m, jobs[1]);
  m.schedule(jobs[1], env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(6) * kSym);
  m.b.check_completions(t, 20000);
  check_clean(m, t);

  // Headers of the first job on both sides of the strobe
  std::vector<uint64_t> headers;
  for (const Instant& i : probe.seen) {
    if (i.kind == kInstantHeader && i.tenant == t && i.cycle >= start) headers.push_back(i.cycle);
  }
  probe.env = nullptr;
  if (headers.size() != 2 * batches) {
    env.fail("probe saw " + num(long(headers.size())) + " headers of the two jobs, expected " + num(long(2 * batches)));
  } else {
    env.note("strobe at cycle " + cycles(t0) + ", headers of the first job at " + cycles(headers[0]) + " to " +
             cycles(headers[batches - 1]) + ", of the next job from " + cycles(headers[batches]));
    if (!(headers[0] < t0 && headers[batches - 1] > t0)) env.fail("the strobe does not fall between the first and the last header of the job");
    if (headers[batches] <= t0) env.fail("the next job's first header does not follow the strobe");
  }
}

// DL GAINS COMMITTED IN THE MIDDLE OF A DL JOB
// The gains of tenant A are committed at a strobe between batch 1 and batch 2
// of a DL job, and more DL_GAIN_a are written after the strobe. The job keeps
// its gains. The next job copies the shadow gains at its first vector,
// including the later writes, and a job after it keeps them although the
// shadow changes again without a commit. Last, gains committed at a strobe
// with no DL job stay pending across a soft reset of the tenant, and the
// first DL job after it copies them with a write made after the reset.
void test_cfg_dl_gain_job(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 16;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
    c.dl_gain.assign(size_t(kAnt), 0x00004000u);
  });
  env.watchdog_cycles = 20 * kSym;
  InstantLog& probe = instant_log();
  probe.env = &env;
  probe.seen.clear();
  mtr::Rng rng(env.seed * 83 + 1);
  mtr::DlGains gains(m.b.sz);
  gains.commit(t);  // the bring-up commit
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob zf = m.make_est(t, s1, kLay, 0xF, 0, nprb, rng, mtr::KIND_ZF);
  m.start_est(t, zf, true);
  m.finish_est({{t, &zf}}, 100000);

  mtr::TenantCfg shadow = m.b.cfg[t];
  std::vector<DlStream> jobs;
  jobs.reserve(3);
  const int symbols[3] = {1, 3, 5};
  for (int k = 0; k < 3; ++k) jobs.push_back(make_dl(m, t, zf, s2, symbols[k], 0, nprb, kLay, rng));
  mtr::DlOut model(m.b.sz);
  auto predict = [&](DlStream& s, const mtr::TenantCfg& shadow_now, const mtr::Bank& bank) {
    const std::vector<uint32_t> g = gains.first_vector(t, true, shadow_now);
    s.job.expected = mtr::dl_job(m.b.sz, s.job.desc, mtr::with_gains(m.b.cfg[t], g), bank, s.job.s, t);
    s.jid = m.b.admitted[t] % 16;
    const size_t total = s.job.s.size();
    for (size_t i = 0; i < total; ++i) model.step(t, s.jid, i == 0, i + 1 == total, s.job.expected.precoded[i], g);
    return g;
  };

  // First job across the commit
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const std::vector<uint32_t> g0 = predict(jobs[0], shadow, zf.bank);
  for (int a = 0; a < kAnt; a += 3) shadow.dl_gain[size_t(a)] = 0x00007000u;
  const mtr::DlResult split2 = dl_split(m.b.sz, jobs[0].job, m.b.cfg[t], shadow, zf.bank, t, 2);
  if (same_beats(split2.beats, jobs[0].job.expected.beats)) env.fail("the gains chosen give the same samples, the test cannot see a wrong one");
  expect_and_push(m, jobs[0]);
  request_commit(m, t);
  const uint64_t start = env.cycle() + 16;
  const size_t split = 96;
  const uint64_t gap = 1500;
  schedule_dl_range(m, jobs[0], 0, split, start, 1.0);
  schedule_dl_range(m, jobs[0], split, jobs[0].job.s.size(), start + gap, 1.0);
  const uint64_t entries_before = env.dl.tenant_entries[t];
  // The job takes the pending copy of the bring-up commit at its first vector, so the gains
  // committed at the strobe are written after that vector.
  env.wait_until([&] { return env.dl.tenant_entries[t] > entries_before; }, gap, "first DL entry of batch 0");
  for (int a = 0; a < kAnt; a += 3) env.write(tenant_reg(t, kDlGain + 4 * uint32_t(a)), shadow.dl_gain[size_t(a)]);
  m.b.cfg[t] = shadow;
  env.wait_until([&] { return env.dl.tenant_entries[t] > entries_before + 48; }, gap, "first DL entry of batch 1");
  const uint64_t t0 = slot_strobe_at(m, env.cycle() + 2);
  check_committed(m, t);
  gains.commit(t);

  // Shadow writes after the strobe, before the next job
  for (int a = 1; a < kAnt; a += 4) {
    shadow.dl_gain[size_t(a)] = 0x10002800u;
    env.write(tenant_reg(t, kDlGain + 4 * uint32_t(a)), shadow.dl_gain[size_t(a)]);
  }
  m.b.cfg[t] = shadow;
  const uint64_t written = env.cycle();
  const std::vector<uint32_t> g1 = predict(jobs[1], shadow, zf.bank);
  if (g1 == g0) env.fail("the model's next job keeps the old gains");
  expect_and_push(m, jobs[1]);
  m.b.schedule_dl(t, jobs[1].job, env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(6) * kSym);

  // Shadow change without a commit
  for (int a = 2; a < kAnt; a += 5) {
    shadow.dl_gain[size_t(a)] = 0x00002000u;
    env.write(tenant_reg(t, kDlGain + 4 * uint32_t(a)), shadow.dl_gain[size_t(a)]);
  }
  m.b.cfg[t] = shadow;
  const std::vector<uint32_t> g2 = predict(jobs[2], shadow, zf.bank);
  if (g2 != g1) env.fail("the model's third job does not keep the copied gains");
  const mtr::DlResult leaked = mtr::dl_job(m.b.sz, jobs[2].job.desc, shadow, zf.bank, jobs[2].job.s, t);
  if (same_beats(leaked.beats, jobs[2].job.expected.beats)) env.fail("the shadow change gives the same samples, the test cannot see it");
  expect_and_push(m, jobs[2]);
  m.b.schedule_dl(t, jobs[2].job, env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(6) * kSym);
  m.b.check_completions(t, 20000);
  m.b.check_dl_registers(t, model, "after the three DL jobs");

  // Commit, soft reset and one more shadow write before the next job
  {
    const int n = (env.slot() + 1) & 0xFF;
    env.advance_to(n, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    const std::vector<uint32_t> kept = gains.committed(t);
    for (int a = 0; a < kAnt; a += 2) shadow.dl_gain[size_t(a)] = 0x00003000u;
    m.b.cfg[t] = shadow;
    request_commit(m, t);
    slot_strobe_at(m, env.cycle() + 50);
    check_committed(m, t);
    gains.commit(t);
    const mtr::TenantCfg at_strobe = shadow;
    env.write(kHostTenRst, 1u << t);
    m.banks[t].reset();
    gains.soft_reset(t);
    model.soft_reset(t);
    env.wait_until([&] { return ((env.read(kHostTenRst) >> t) & 1) == 0; }, 200, "end of the soft reset");
    shadow.dl_gain[1] = 0x00005000u;
    env.write(tenant_reg(t, kDlGain + 4), shadow.dl_gain[1]);
    m.b.cfg[t] = shadow;

    const int s3 = (env.slot() + 1) & 0xFF;
    EstJob zf2 = m.make_est(t, s3, kLay, 0xF, 0, nprb, rng, mtr::KIND_ZF);
    m.start_est(t, zf2, true);
    m.finish_est({{t, &zf2}}, 100000);
    env.advance_to((s3 - 1) & 0xFF, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    std::vector<DlStream> last;
    last.reserve(1);
    last.push_back(make_dl(m, t, zf2, s3, 1, 0, nprb, kLay, rng));
    const std::vector<uint32_t> g3 = predict(last[0], shadow, zf2.bank);
    const mtr::DlResult no_write = mtr::dl_job(m.b.sz, last[0].job.desc, at_strobe, zf2.bank, last[0].job.s, t);
    const mtr::DlResult dropped = mtr::dl_job(m.b.sz, last[0].job.desc, mtr::with_gains(shadow, kept), zf2.bank, last[0].job.s, t);
    if (same_beats(no_write.beats, last[0].job.expected.beats) || same_beats(dropped.beats, last[0].job.expected.beats)) {
      env.fail("the gains after the soft reset give the same samples as the strobe's or the old ones, the test cannot see a wrong copy");
    }
    if (g3[1] != 0x00005000u) env.fail("the model's job after the soft reset does not copy the pending gains");
    expect_and_push(m, last[0]);
    m.b.schedule_dl(t, last[0].job, env.cycle() + 16, 0.5);
    run_to_end(m, uint64_t(6) * kSym);
    m.b.check_completions(t, 20000);
    m.b.check_dl_registers(t, model, "after the soft reset and the fourth DL job");
    env.note("gains committed before a soft reset copied by the first DL job after it");
  }
  check_clean(m, t);

  // First vectors against the strobe and the writes
  std::vector<Instant> firsts;
  for (const Instant& i : probe.seen) {
    if (i.kind == kInstantDlFirst && i.tenant == t && i.cycle >= start) firsts.push_back(i);
  }
  probe.env = nullptr;
  if (firsts.size() < 3) {
    env.fail("probe saw " + num(long(firsts.size())) + " first DL vectors");
    return;
  }
  if (!(firsts[0].cycle < t0 && firsts[2].cycle > t0)) env.fail("the strobe does not fall between batch 0 and batch 2 of the first job");
  const Instant* next = nullptr;
  for (const Instant& i : firsts) {
    if (i.info == jobs[1].jid) {
      next = &i;
      break;
    }
  }
  if (next == nullptr || next->cycle <= written) env.fail("the next job's first vector does not follow the DL_GAIN writes");
}

// SAMPLING INSTANTS ON THE STROBE CYCLE
// Each instant is first observed by its probe with the strobe far away. The
// same stimulus is then repeated with the committing slot strobe placed on the
// instant (old value) and on the cycle before it (the instant in the cycle
// after the strobe, new value). The probe must see the instant where it was
// learnt, or the alignment is lost and the test fails.
//   UL header: CFG_LLR_SCALE of tenant 0, at ap_dm_hdr_valid of the job's first batch.
//   DL vector: DL gains of tenant 1, at the job's first ap_dl_valid.
//   EST start: CFG_FLOOR of tenant 2, at the rise of sch_gr_est_act.
//   Push: CFG_NPRB and CFG_UL_DEADLINE of tenant 3, at csr_sch_push_valid.
//   The first placed run commits a narrow carrier and the second commits the
//   wide one back, so that every placed run changes the setting.
void test_cfg_strobe_edge(Env& env) {
  Multi m(env);
  const int ul = 0, dl = 1, est_t = 2, push_t = 3;
  const int nprb = 8;
  m.bring_up(0xF, kSym, [&](int u, mtr::TenantCfg& c) {
    // a rate that the share check takes at a quarter of the array each
    c.rate = 16;
    c.kinds = 0xF;
    c.nprb = u == push_t ? 16 : nprb;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.llr_scale = 0x0040;
    c.ul_deadline = uint16_t(2 * kSym);
    c.dl_lead = 0;
    if (u == dl) c.dl_gain.assign(size_t(kAnt), 0x00004000u);
    if (u == est_t) c.floor = 0;
  });
  env.watchdog_cycles = 20 * kSym;
  InstantLog& probe = instant_log();
  probe.env = &env;
  probe.seen.clear();
  mtr::Rng rng(env.seed * 89 + 1);
  const int s0 = (env.slot() + 1) & 0xFF;
  EstJob bank_ul = m.make_est(ul, s0, kLay, 0xF, 0, nprb, rng);
  EstJob bank_dl = m.make_est(dl, s0, kLay, 0xF, 0, nprb, rng, mtr::KIND_ZF);
  EstJob bank_push = m.make_est(push_t, s0, kLay, 0xF, 0, 16, rng);
  m.start_est(ul, bank_ul, true);
  m.start_est(dl, bank_dl, true);
  m.start_est(push_t, bank_push, true);
  m.finish_est({{ul, &bank_ul}, {dl, &bank_dl}, {push_t, &bank_push}}, 100000);
  const char* names[3] = {"learnt", "strobe on the instant", "instant in the cycle after the strobe"};

  // Next slot's symbol 13 with the strobe held.
  auto to_last_symbol = [&]() {
    const int n = (env.slot() + 1) & 0xFF;
    env.advance_to(n, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    return n;
  };
  // Slot strobe placed before the stimulus: run 0 none, run 1 on the instant, run 2 on the cycle before it.
  auto place = [&](int run, uint64_t base, int64_t offset) {
    if (run == 0) return uint64_t(0);
    const uint64_t at = base + uint64_t(offset) - (run == 2 ? 1 : 0);
    env.strobe_in(int(at - env.cycle()));
    return at;
  };
  auto after_strobe = [&](int run, uint64_t at, const Instant* seen, uint64_t base, int64_t offset, const std::string& what) {
    if (run == 0) {
      env.note(what + ": instant learnt " + num(long(offset)) + " cycles after the stimulus");
      return;
    }
    env.wait_until([&] { return env.last_sym_stb() >= at; }, 20000, "placed strobe");
    env.strobe_in(kSym);
    if (env.last_sym_stb() != at || env.symbol() != 0) env.fail(what + ": the strobe was not placed at cycle " + cycles(at));
    if (seen == nullptr || int64_t(seen->cycle - base) != offset) {
      env.fail(what + ", " + names[run] + ": instant at " + (seen ? num(long(seen->cycle - base)) : std::string("none")) +
               " cycles after the stimulus, learnt " + num(long(offset)) + ", alignment lost");
    }
  };

  // UL HEADER
  {
    mtr::DemapScale demap(m.b.sz);
    const uint16_t scales[3] = {0x0040, 0x0019, 0x0071};
    int64_t offset = 0;
    for (int run = 0; run < 3; ++run) {
      const int n = to_last_symbol();
      Stream s = m.make_ul(ul, bank_ul, n, kSymsPerSlot - 1, 0, 4, mtr::MOD_QAM16, rng);
      const uint16_t old_scale = m.b.cfg[ul].llr_scale;
      if (run > 0) {
        m.b.cfg[ul].llr_scale = scales[run];
        request_commit(m, ul);
      }
      const uint16_t committed = run == 2 ? scales[run] : old_scale;
      mtr::TenantCfg c = m.b.cfg[ul];
      c.llr_scale = demap.batch(ul, true, committed);
      s.job.expected = mtr::ul_job(m.b.sz, s.job.desc, c, bank_ul.bank, s.job.y, ul);
      if (run > 0) {
        mtr::TenantCfg other = c;
        other.llr_scale = run == 2 ? old_scale : scales[run];
        if (same_beats(mtr::ul_job(m.b.sz, s.job.desc, other, bank_ul.bank, s.job.y, ul).beats, s.job.expected.beats)) {
          env.fail("UL header: the scales give the same LLRs, the test cannot see a wrong one");
        }
      }
      std::vector<Stream> keep(1, s);
      expect_and_push(m, keep[0]);
      const uint64_t base = env.cycle() + 16;
      m.schedule(keep[0], base, 1.0);
      const uint64_t at = place(run, base, offset);
      env.wait_until([&] { return probe.first(kInstantHeader, ul, base) != nullptr; }, 20000, "UL header");
      const Instant* h = probe.first(kInstantHeader, ul, base);
      if (run == 0 && h) offset = int64_t(h->cycle - base);
      after_strobe(run, at, h, base, offset, "UL header");
      run_to_end(m, uint64_t(4) * kSym);
      m.b.check_completions(ul, 20000);
      env.note(std::string("UL header, ") + names[run] + ": scale " + hex32(c.llr_scale) + " expected");
    }
    check_clean(m, ul);
  }

  // DL FIRST VECTOR
  {
    mtr::DlGains gains(m.b.sz);
    gains.commit(dl);
    mtr::TenantCfg shadow = m.b.cfg[dl];
    int64_t offset = 0;
    // run 3 is a job without a commit between the two edges
    auto dl_run = [&](int run, uint32_t gain) {
      const int placed = run == 3 ? 0 : run;
      const int n = to_last_symbol();
      std::vector<DlStream> keep(1, make_dl(m, dl, bank_dl, (n + 1) & 0xFF, 1, 0, 4, kLay, rng));
      DlStream& s = keep[0];
      if (placed > 0) {
        for (int a = 0; a < kAnt; a += 2) shadow.dl_gain[size_t(a)] = gain;
        m.b.cfg[dl] = shadow;
        request_commit(m, dl);
      }
      if (run == 2) gains.commit(dl);
      const std::vector<uint32_t> g = gains.first_vector(dl, true, shadow);
      if (run == 1) gains.commit(dl);
      s.job.expected = mtr::dl_job(m.b.sz, s.job.desc, mtr::with_gains(shadow, g), bank_dl.bank, s.job.s, dl);
      expect_and_push(m, s);
      const uint64_t base = env.cycle() + 16;
      m.b.schedule_dl(dl, s.job, base, 1.0);
      const uint64_t at = place(placed, base, offset);
      env.wait_until([&] { return probe.first(kInstantDlFirst, dl, base) != nullptr; }, 20000, "first DL vector");
      const Instant* f = probe.first(kInstantDlFirst, dl, base);
      if (run == 0 && f) offset = int64_t(f->cycle - base);
      after_strobe(placed, at, f, base, offset, "DL first vector");
      run_to_end(m, uint64_t(4) * kSym);
      m.b.check_completions(dl, 20000);
      env.note(std::string("DL first vector, ") + (run == 3 ? "next job" : names[placed]) + ": gain of antenna 0 " +
               hex32(g[0]) + " expected");
      return g;
    };
    const std::vector<uint32_t> g0 = dl_run(0, 0);
    const std::vector<uint32_t> g1 = dl_run(1, 0x00006000u);
    if (g1 != g0) env.fail("DL first vector: the model copies at the strobe cycle itself");
    // the pending copy is taken by the next job, so the last run starts with none pending
    const std::vector<uint32_t> g3 = dl_run(3, 0);
    if (g3 == g1) env.fail("DL first vector: the model's next job keeps the old gains");
    const std::vector<uint32_t> g2 = dl_run(2, 0x00002800u);
    if (g2 == g3) env.fail("DL first vector: the model does not copy in the cycle after the strobe");
    check_clean(m, dl);
  }

  // EST JOB START
  {
    const uint32_t floors[3] = {0, 1u << 30, 0};
    int64_t offset = 0;
    for (int run = 0; run < 3; ++run) {
      const int n = to_last_symbol();
      const uint32_t old_floor = m.b.cfg[est_t].floor;
      if (run > 0) {
        m.b.cfg[est_t].floor = floors[run];
        request_commit(m, est_t);
      }
      mtr::TenantCfg c = m.b.cfg[est_t];
      c.floor = run == 2 ? floors[run] : old_floor;
      EstJob job = m.make_est(est_t, (n + 2) & 0xFF, kLay, 0xF, 0, nprb, rng);
      const int base_addr = mtr::BankTable::bank_base(c, m.banks[est_t].last);
      job.bank = mtr::est_job(m.b.sz, job.desc, c, job.h, base_addr);
      if (run > 0) {
        mtr::TenantCfg other = c;
        other.floor = run == 2 ? old_floor : floors[run];
        if (mtr::est_job(m.b.sz, job.desc, other, job.h, base_addr).floored == job.bank.floored) {
          env.fail("EST start: the floors give the same pivot count, the test cannot see a wrong one");
        }
      }
      m.b.expect_completion(est_t, mtr::completion_entry(job.desc.tag, mtr::ST_OK, mtr::JOB_EST, job.bank.floored), "EST");
      const uint64_t base = env.cycle();
      const uint64_t at = place(run, base, offset);
      m.b.push_ok(est_t, job.desc);
      env.wait_until([&] { return probe.first(kInstantEstStart, est_t, base) != nullptr; }, 20000, "EST start");
      const Instant* e = probe.first(kInstantEstStart, est_t, base);
      if (run == 0 && e) offset = int64_t(e->cycle - base);
      after_strobe(run, at, e, base, offset, "EST start");
      m.b.send_est(est_t, job);
      m.finish_est({{est_t, &job}}, 100000);
      env.note(std::string("EST start, ") + names[run] + ": " + num(job.bank.floored) + " floored groups expected");
    }
  }

  // DESCRIPTOR PUSH
  {
    int64_t offset = 0;
    const mtr::TenantCfg wide = m.b.cfg[push_t];
    mtr::TenantCfg narrow = wide;
    narrow.nprb = 8;
    narrow.ul_deadline = 2000;
    for (int run = 0; run < 3; ++run) {
      const int n = to_last_symbol();
      std::vector<Stream> keep(1, m.make_ul(push_t, bank_push, (n + 1) & 0xFF, 1, 0, 16, mtr::MOD_QPSK, rng));
      Stream& s = keep[0];
      const mtr::TenantCfg old_cfg = m.b.cfg[push_t];
      const mtr::TenantCfg& next_cfg = run == 1 ? narrow : wide;
      if (run > 0) {
        m.b.cfg[push_t] = next_cfg;
        request_commit(m, push_t);
      }
      if (run > 0 && old_cfg.nprb == next_cfg.nprb) env.fail("push: the commit does not change CFG_NPRB, the run cannot see the edge");
      const mtr::TenantCfg& sampled = run == 2 ? next_cfg : old_cfg;
      const bool admitted = s.job.desc.prb0 + s.job.desc.nprb <= sampled.nprb;
      const std::array<uint32_t, 3> w = s.job.desc.pack();
      env.write(tenant_reg(push_t, kDesc0), w[0]);
      env.write(tenant_reg(push_t, kDesc1), w[1]);
      const uint64_t base = env.cycle();
      const uint64_t at = place(run, base, offset);
      if (admitted) {
        // deadline of the push: the tail comes 2500 cycles after the target strobe
        const mtr::JobSettings js = mtr::push_settings(sampled);
        const size_t head = 96;
        if (cut_by(env, mtr::ul_deadline_cycle(0, js), 16 + head + kSettle, 2500, 2500 + 96 + kSettle, "push"))
          expect_ul_cut(m, s, bank_push.bank, sampled, head);
        m.track(&s);
        m.expect(s);
      }
      PushLog& widths = push_log();
      widths.env = &env;
      widths.seen.clear();
      const ApbResult r = env.apb(true, tenant_reg(push_t, kDesc2), w[2]);
      widths.env = nullptr;
      if (!r.slverr) ++m.b.admitted[push_t];
      const Instant* p = probe.first(kInstantPush, push_t, base);
      // The scheduler sees the committed carrier change from the cycle after the strobe.
      bool shown = false;
      for (const PushWidth& pw : widths.seen) {
        if (pw.tenant != push_t || pw.phase != 2) continue;
        shown = true;
        if (run > 0 && pw.cycle != at + 1)
          env.fail(std::string("push, ") + names[run] + ": csr_cfg_nprb changes in cycle " + num(long(pw.cycle - base)) +
                   " after the stimulus, the strobe is at " + num(long(at - base)));
      }
      if (run > 0 && !shown) env.fail(std::string("push, ") + names[run] + ": the commit did not reach csr_cfg_nprb during the push");
      for (const PushWidth& pw : widths.seen) {
        if (pw.tenant != push_t) continue;
        const char* when[3] = {" in the cycle of csr_sch_push_valid", " in the cycle after csr_sch_push_valid", " first shown"};
        env.note(std::string("push, ") + names[run] + ": csr_cfg_nprb " + num(pw.nprb) + when[pw.phase] + ", cycle " +
                 num(long(pw.cycle - base)) + " after the stimulus" + (run > 0 ? ", strobe at " + num(long(at - base)) : std::string()));
      }
      if (run == 0 && p) offset = int64_t(p->cycle - base);
      if (run == 0) env.strobe_in(100);
      after_strobe(run, at, p, base, offset, "push");
      if (r.slverr == admitted) {
        env.fail(std::string("push, ") + names[run] + ": descriptor of 16 PRBs " + (r.slverr ? "refused" : "admitted") +
                 ", expected " + (admitted ? "admitted" : "refused") + " with CFG_NPRB " + num(sampled.nprb));
      }
      if (!admitted) {
        const std::vector<uint32_t> log = m.b.read_error_log(push_t);
        if (log.empty() || (log.back() & 0xFFu) != uint32_t((kElPush << 4) | mtr::VE_PRB)) {
          env.fail("push, " + std::string(names[run]) + ": error log " + (log.empty() ? std::string("empty") : hex32(log.back())) +
                   ", expected an EL_PUSH entry with VE_PRB");
        }
        env.note(std::string("push, ") + names[run] + ": refused with CFG_NPRB " + num(sampled.nprb));
        continue;
      }
      env.on_strobe = [&](int slot, int symbol, uint64_t cycle) {
        if (slot != s.job.desc.slot || symbol != s.job.desc.sym) return;
        schedule_range(m, s, 0, 96, cycle + 16, 1.0);
        schedule_range(m, s, 96, s.job.y.size(), cycle + 2500, 1.0);
      };
      run_to_end(m, uint64_t(4) * kSym);
      env.on_strobe = nullptr;
      env.step(3000);
      m.b.check_completions(push_t, 20000);
      env.note(std::string("push, ") + names[run] + ": admitted with CFG_UL_DEADLINE " + num(sampled.ul_deadline));
    }
  }
  probe.env = nullptr;
}

}  // namespace

const std::vector<TestCase>& cfg_tests() {
  static const std::vector<TestCase> tests = {
      {"cfg_commit_zf", test_cfg_commit_zf},
      {"cfg_commit_auto", test_cfg_commit_auto},
      {"cfg_commit_batch", test_cfg_commit_batch},
      {"cfg_auto_count_reset", test_cfg_auto_count_reset},
      {"cfg_budget_push", test_cfg_budget_push},
      {"cfg_deadline_job", test_cfg_deadline_job},
      {"cfg_lead_job", test_cfg_lead_job},
      {"cfg_llr_scale_job", test_cfg_llr_scale_job},
      {"cfg_dl_gain_job", test_cfg_dl_gain_job},
      {"cfg_strobe_edge", test_cfg_strobe_edge},
  };
  return tests;
}

}  // namespace tb
