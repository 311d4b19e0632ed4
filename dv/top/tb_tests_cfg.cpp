#include <algorithm>
#include <cstdio>

#include "tb_plan.h"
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
// Each is sampled per batch: the LLR scale when the batch's header reaches the
// demapper, the DL gains when the batch's first vector reaches mtr_dlout. The
// slot strobe is forced once the first output of batch 1 is seen, so it falls
// inside that batch. Batches 0 and 1 must use the old value and the later
// batches, whose vectors arrive after a gap, the new one.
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
    const size_t batches = mtr::job_batch_list(job.job.desc, before).size();
    std::vector<mtr::TenantCfg> per_batch(batches, before);
    for (size_t k = 2; k < batches; ++k) per_batch[k] = after;
    job.job.expected = mtr::ul_job(m.b.sz, job.job.desc, before, mmse.bank, job.job.y, t, mtr::ST_OK, per_batch);
    const mtr::UlResult old_all = mtr::ul_job(m.b.sz, job.job.desc, before, mmse.bank, job.job.y, t);
    std::vector<mtr::TenantCfg> mid(batches, before);
    for (size_t k = 1; k < batches; ++k) mid[k] = after;
    const mtr::UlResult new_mid = mtr::ul_job(m.b.sz, job.job.desc, before, mmse.bank, job.job.y, t, mtr::ST_OK, mid);
    if (same_beats(old_all.beats, job.job.expected.beats) || same_beats(new_mid.beats, job.job.expected.beats)) {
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
    const size_t batches = mtr::job_batch_list(job.job.desc, before).size();
    std::vector<mtr::TenantCfg> per_batch(batches, before);
    for (size_t k = 2; k < batches; ++k) per_batch[k] = after;
    job.job.expected = mtr::dl_job(m.b.sz, job.job.desc, before, zf.bank, job.job.s, t, mtr::ST_OK, per_batch);
    const mtr::DlResult old_all = mtr::dl_job(m.b.sz, job.job.desc, before, zf.bank, job.job.s, t);
    std::vector<mtr::TenantCfg> mid(batches, before);
    for (size_t k = 1; k < batches; ++k) mid[k] = after;
    const mtr::DlResult new_mid = mtr::dl_job(m.b.sz, job.job.desc, before, zf.bank, job.job.s, t, mtr::ST_OK, mid);
    if (same_beats(old_all.beats, job.job.expected.beats) || same_beats(new_mid.beats, job.job.expected.beats)) {
      env.fail("the DL gains chosen give the same samples for other batch splits, the test cannot see a wrong one");
    }
    expect_and_push(m, job);
    env.advance_to(s2, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    m.b.cfg[t] = after;
    request_commit(m, t);
    const uint64_t start = env.cycle() + 16;
    schedule_dl_range(m, job, 0, split, start, 1.0);
    schedule_dl_range(m, job, split, job.job.s.size(), start + gap, 1.0);
    const uint64_t entries_before = env.dl.tenant_entries[t];
    env.wait_until([&] { return env.dl.tenant_entries[t] > entries_before + uint64_t(batch); }, gap,
                   "first DL entry of batch 1");
    if (env.cycle() + 100 > start + gap) env.fail("batch 1 left dl_ant_m too late for the gap before batch 2");
    slot_strobe_now(m);
    check_committed(m, t);
    env.note("DL gains committed after entry " + num(long(env.dl.tenant_entries[t] - entries_before)) + " of the DL packet, " +
             num(long(env.cycle() - start)) + " cycles after its first vector");
    run_to_end(m, uint64_t(4) * kSym);
    m.b.check_completions(t, 20000);

    // Power report and clips from the vectors with their batch's gains.
    mtr::DlOut model(m.b.sz);
    const std::vector<mtr::Batch> list = mtr::job_batch_list(job.job.desc, before);
    const size_t total = size_t(job.job.desc.nvec());
    for (size_t k = 0; k < list.size(); ++k) {
      std::vector<uint32_t> gains;
      for (int a = 0; a < m.b.sz.ant; ++a) gains.push_back(mtr::dl_gain(per_batch[k], a));
      for (int i = list[k].first_vec; i < list[k].first_vec + list[k].nvec; ++i) {
        model.step(t, job.jid, size_t(i) + 1 == total, job.job.expected.precoded[size_t(i)], gains);
      }
    }
    m.b.check_dl_registers(t, model, "DL job across the gain commit");
  }

  // ADMM job of symbol 13 of slot s4: the scale of a batch is the one at its
  // header, also for the LLRs that leave in the drain after the strobe.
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
    const size_t batches = mtr::job_batch_list(job.job.desc, before).size();
    std::vector<mtr::TenantCfg> per_batch(batches, before);
    for (size_t k = 2; k < batches; ++k) per_batch[k] = after;
    job.job.expected = mtr::ul_job(m.b.sz, job.job.desc, before, admm.bank, job.job.y, t, mtr::ST_OK, per_batch);
    std::vector<mtr::TenantCfg> mid(batches, before);
    for (size_t k = 1; k < batches; ++k) mid[k] = after;
    const mtr::UlResult new_mid = mtr::ul_job(m.b.sz, job.job.desc, before, admm.bank, job.job.y, t, mtr::ST_OK, mid);
    if (same_beats(new_mid.beats, job.job.expected.beats)) {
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

}  // namespace

const std::vector<TestCase>& cfg_tests() {
  static const std::vector<TestCase> tests = {
      {"cfg_commit_zf", test_cfg_commit_zf},
      {"cfg_commit_auto", test_cfg_commit_auto},
      {"cfg_commit_batch", test_cfg_commit_batch},
      {"cfg_auto_count_reset", test_cfg_auto_count_reset},
      {"cfg_budget_push", test_cfg_budget_push},
  };
  return tests;
}

}  // namespace tb
