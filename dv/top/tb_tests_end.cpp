#include "tb_flow.h"
#include "tb_plan.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr int kSym = 3000;
constexpr int kHold = 1000000;  // keeps the next strobe away until the test moves it

std::string num(long v) { return std::to_string(v); }

uint32_t cq_count(Env& env, int t) { return env.read(tenant_reg(t, kCqCount)) & 0x1F; }

// Forced slot strobe; the symbol in progress must be the last of its slot.
void slot_strobe_soon(Multi& m) {
  if (m.env.symbol() != kSymsPerSlot - 1) m.env.fail("the forced strobe is not a slot strobe");
  const int slot = m.env.slot();
  m.env.strobe_in(50);
  m.env.wait_until([&] { return m.env.slot() != slot; }, 100, "forced slot strobe");
  m.env.strobe_in(kHold);
}

bool same_beat(const mtr::Beat& want, const LlrBeat& got) {
  if (got.last != want.last) return false;
  for (int w = 0; w < want.data.width / 32; ++w) {
    if (got.data[w] != uint32_t(want.data.get(32 * w, 32))) return false;
  }
  return true;
}

// Whether a received packet carries exactly the given beats.
bool same_llr(const std::vector<mtr::Beat>& want, const LlrPacket& got) {
  if (got.beats.size() != want.size()) return false;
  for (size_t k = 0; k < want.size(); ++k) {
    if (!same_beat(want[k], got.beats[k])) return false;
  }
  return true;
}

bool same_dl(const mtr::DlBeat& want, const DlRxBeat& got) {
  if (got.last != want.last || got.tid != want.tid || got.user != want.user) return false;
  for (size_t a = 0; a < want.ant.size(); ++a) {
    const uint32_t w = (uint32_t(uint16_t(want.ant[a].im)) << 16) | uint16_t(want.ant[a].re);
    if (got.ant[a] != w) return false;
  }
  return true;
}

// Antenna vectors first to last - 1 of an UL job, TLAST only on the job's last vector.
void send_vectors(Env& env, int t, const UlJob& job, size_t first, size_t last) {
  for (size_t k = first; k < last && k < job.y.size(); ++k) {
    AntVector v;
    v.tenant = t;
    v.slot = job.desc.slot;
    v.symbol = job.desc.sym;
    v.sos = k == 0;
    v.last = k + 1 == job.y.size();
    for (int a = 0; a < kAnt; ++a) {
      v.ant[a].i = int16_t(job.y[k][size_t(a)].re);
      v.ant[a].q = int16_t(job.y[k][size_t(a)].im);
    }
    env.ant.push(v);
  }
}

// Fifteen jobs of tenant t that end MALFORMED at the head (a layer count other than the bank's),
// each logged with the next job id after jid_a, so that the job after them takes jid_a again.
void push_malformed_wrap(Env& env, Multi& m, int t, const mtr::Desc& like, int first_sym, int syms,
                         int job_type, const std::string& label, int jid_a) {
  for (int k = 0; k < 15; ++k) {
    mtr::Desc d = like;
    d.tag = m.next_tag[t]++ & 0xFF;
    d.sym = first_sym + k % syms;
    d.nprb = 1;
    d.layers = kLay - 1;
    m.b.expect_completion(t, mtr::completion_entry(d.tag, mtr::ST_MALFORMED, job_type, 0),
                          "malformed " + label + " tag " + num(d.tag));
    m.b.push_ok(t, d);
  }
  m.b.check_completions(t, 20000);
  std::vector<uint32_t> log = m.b.read_error_log(t);
  for (size_t k = 0; k < 15; ++k) {
    const int want = (jid_a + 1 + int(k)) % 16;
    if (k >= log.size() || ((log[k] >> 16) & 0xF) != uint32_t(want)) {
      env.fail("error log entry " + num(long(k)) + " of the malformed jobs " + (k < log.size() ? hex32(log[k]) : "missing") +
               ", expected job id " + num(want));
      break;
    }
  }
}

// SOFT RESET AFTER AN UL JOB HAS ENDED
// llr_m_tready is low from before the job, so the job's first beat is
// presented and held while every later beat waits in the egress partition.
// Once the packet is closed and its OK entry posted, the tenant is reset and
// TREADY rises. The job has ended, so the whole packet must follow and the
// entry stay OK. In the second run a job over two groups has the vectors of
// its first group at the reset, so the held beat is followed by the RESET beat
// and the entry says RESET. In the third the ended job's packet has the first
// group of an open job behind it in the partition. The ended packet must
// leave whole, and the open one, of which no beat was presented, must leave
// nothing and end RESET. Every outcome comes from the model's soft reset.
void test_reset_closed_ul(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.sym_cycles = 4000;
  f.bring_up(4, 0);
  const int t = f.t;
  const int layers = capped_layers(4);
  int done = 0;    // the EST jobs and the UL jobs that end OK
  int resets = 0;  // entries with RESET
  const char* names[3] = {"ended job", "open job", "ended job ahead of an open one"};

  for (int run = 0; run < 3; ++run) {
    if (run > 0) {
      env.advance_to((env.slot() + 1) & 0xFF, 0);
      env.strobe_in(f.sym_cycles);
    }
    const bool with_ended = run != 1;
    const bool with_open = run != 0;
    EstJob e = f.est(layers, 0xF, 0, with_open ? 4 : 2, layer_scale(layers));
    ++done;
    std::vector<UlSpec> specs;
    if (with_ended) specs.push_back({0, 2, mtr::MOD_QAM64, 0});
    if (with_open) specs.push_back({0, 4, mtr::MOD_QAM16, 1});
    std::vector<UlJob> jobs = f.make_round(e, specs);
    const std::string name = names[run];
    env.sink.stall_prob = 1.0;
    const uint64_t beats_before = env.sink.beats;
    f.push_round(jobs);
    f.bind_instant(e);

    // The open job gets the vectors of its first group only.
    for (const UlJob& job : jobs) {
      const bool open = job.desc.nprb == 4;
      f.wait_receiving(20000);
      send_vectors(env, t, job, 0, open ? job.y.size() / 2 : job.y.size());
      env.wait_until([&] { return env.ant.idle(); }, 4000, "antenna vectors accepted");
    }

    // First beat held, then 300 cycles
    if (!env.wait_until([&] { return env.dut->llr_m_tvalid != 0; }, 5000, "first LLR beat presented")) return;
    const uint64_t presented = env.cycle();
    if (with_ended) env.wait_until([&] { return cq_count(env, t) >= 1; }, 2000, "completion entry of the ended job");
    while (env.cycle() < presented + 300) env.step();
    if (env.sink.beats != beats_before || !env.dut->llr_m_tvalid) env.fail(name + ": the first beat was not held under TREADY low");
    const uint32_t posted = cq_count(env, t);
    if (posted != (with_ended ? 1u : 0u)) env.fail(name + ": " + num(long(posted)) + " entries posted before the reset");
    env.note(name + ": first beat presented at cycle " + num(long(presented)) + ", " + num(long(posted)) +
             " entry posted, soft reset at cycle " + num(long(env.cycle())));

    // The oldest packet has its first beat presented.
    std::vector<mtr::ResetPacket> packets;
    for (const UlJob& job : jobs) {
      mtr::ResetPacket p;
      p.beats = job.expected.beats;
      p.complete = job.desc.nprb == 2;
      p.presented = packets.empty() ? 1 : 0;
      packets.push_back(p);
    }
    const mtr::ResetOutcome out = mtr::ul_soft_reset(f.b.sz, t, packets);
    for (size_t k = 0; k < jobs.size(); ++k) {
      const UlJob& job = jobs[k];
      const std::string what = name + ", tag " + num(job.desc.tag);
      if (!out.packets[k].empty()) {
        ExpectedPacket e;
        e.name = what;
        e.beats = out.packets[k];
        e.layers = job.desc.layers;
        e.bits = mtr::mod_bits(job.desc.mod);
        e.x = job.expected.x;
        f.b.expected[t].push_back(e);
      }
      f.b.expect_completion(t, mtr::completion_entry(job.desc.tag, out.status[k], mtr::JOB_UL, 0), what);
      if (out.status[k] == mtr::ST_OK) ++done;
      if (out.status[k] == mtr::ST_RESET) ++resets;
    }

    env.write(kHostTenRst, 1u << t);
    env.sink.stall_prob = 0.0;
    env.wait_until([&] { return ((env.read(kHostTenRst) >> t) & 1) == 0; }, 100, "end of the soft reset");
    f.b.drain(4000);
    f.b.check_completions(t, 4000);
  }

  if (f.counter(kCntDone) != uint32_t(done)) env.fail("CNT_DONE " + num(f.counter(kCntDone)) + ", expected " + num(done));
  const uint32_t aborted = f.counter(kCntAbort + 4 * mtr::ST_RESET);
  if (aborted != uint32_t(resets)) env.fail("CNT_ABORT_6 " + num(aborted) + ", expected " + num(resets));
  if (f.counter(kCntDrop) != 0) env.fail("CNT_DROP " + num(f.counter(kCntDrop)));
  env.note("packets checked " + num(long(f.b.packets_checked)) + ", LLRs " + num(long(f.b.llrs_checked)));
}

// SOFT RESET AROUND THE TLAST ENTRY OF A DL JOB
// One ZF bank of 1 PRB and one DL job of 12 vectors, dl_ant_m always ready.
// A first run without a reset in the job gives the cycle of the TLAST beat
// after the last layer vector. Every later run places the TEN_RST write so
// that its pready cycle falls 0 to 10 cycles before that beat. Each run's
// packet is either whole or cut, and the entry must say OK or RESET to match.
// The TLAST cycle itself must give a whole packet, ten cycles before it a cut
// one, and the runs must pass from whole to cut only once.
void test_reset_closed_dl(Env& env) {
  Multi m(env);
  const int t = 0;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = 4;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
  });
  env.watchdog_cycles = 20 * kSym;
  env.dl.stall_prob = 0.0;
  m.b.scored[t] = false;
  mtr::Rng rng(env.seed * 97 + 1);
  uint64_t last_accept = 0;
  env.lay.on_accept = [&](const LayVector& v, uint64_t cycle) {
    if (v.tenant == t && v.last) last_accept = cycle;
  };

  const int kRuns = 12;  // the reference run, then offsets 0 to 10
  int64_t delay = -1;    // TLAST beat after the last layer vector
  int64_t latency = -1;  // pready after the start of a TEN_RST write
  std::vector<int64_t> beat_at;  // reference beats after the last layer vector
  int done = 0, resets = 0;
  std::vector<int> whole(kRuns, -1);

  for (int run = 0; run < kRuns; ++run) {
    const int offset = run - 1;
    const int s = (env.slot() + (env.symbol() >= kSymsPerSlot - 1 ? 2 : 1)) & 0xFF;
    EstJob zf = m.make_est(t, s, kLay, 0xF, 0, 1, rng, mtr::KIND_ZF);
    m.start_est(t, zf, true);
    m.finish_est({{t, &zf}}, 100000);
    ++done;
    DlStream job = make_dl(m, t, zf, s, 0, 0, 1, kLay, rng);
    m.b.push_ok(t, job.job.desc);
    env.advance_to((s - 1) & 0xFF, kSymsPerSlot - 1);
    env.strobe_in(kHold);
    const size_t logged = m.b.dl_log[t].size();
    last_accept = 0;
    m.b.schedule_dl(t, job.job, env.cycle() + 16, 1.0);
    if (!env.wait_until([&] { return last_accept != 0; }, 2000, "last layer vector")) return;
    const uint64_t base = last_accept;

    // Reset placed on the cycle learnt from the reference run
    uint64_t reset_at = 0;
    if (run == 0) {
      env.wait_until([&] { m.b.check_packets(); return m.b.dl_log[t].size() > logged; }, 2000, "reference DL packet");
      if (m.b.dl_log[t].size() == logged) return;
      const DlRxPacket& p = m.b.dl_log[t].back();
      delay = int64_t(p.last_cycle - base);
      for (const DlRxBeat& beat : p.beats) beat_at.push_back(int64_t(beat.cycle - base));
      env.step(20);
      const uint64_t start = env.cycle();
      const ApbResult r = env.apb(true, kHostTenRst, 1u << t);
      latency = int64_t(r.done_cycle - start);
      reset_at = r.done_cycle;
      env.note("reference run: TLAST beat " + num(long(delay)) + " cycles after the last layer vector, TEN_RST pready " +
               num(long(latency)) + " cycles after the write starts");
    } else {
      const uint64_t target = base + uint64_t(delay - offset);
      const uint64_t start = target - uint64_t(latency);
      if (env.cycle() > start) {
        env.fail("offset " + num(offset) + ": the write cannot start in time");
        return;
      }
      while (env.cycle() < start) {
        env.step();
        m.b.check_packets();
      }
      const ApbResult r = env.apb(true, kHostTenRst, 1u << t);
      reset_at = r.done_cycle;
      if (r.done_cycle != target) {
        env.fail("offset " + num(offset) + ": TEN_RST pready at cycle " + num(long(r.done_cycle)) + ", planned " +
                 num(long(target)));
      }
    }
    env.step(300);
    m.b.check_packets();

    // Packet and entry
    std::vector<DlRxPacket> got(m.b.dl_log[t].begin() + long(logged), m.b.dl_log[t].end());
    const std::vector<mtr::DlBeat>& full = job.job.expected.beats;
    const std::string what = run == 0 ? std::string("reference run") : "reset " + num(offset) + " cycles before TLAST";
    if (got.size() > 1) env.fail(what + ": " + num(long(got.size())) + " DL packets");
    mtr::DlResetPacket packet;
    packet.beats = full;
    if (!got.empty()) {
      const DlRxPacket& p = got[0];
      packet.complete = p.beats.size() == full.size() && same_dl(full.back(), p.beats.back());
      packet.written = packet.complete ? full.size() : p.beats.size() - 1;
      for (size_t k = 0; k < p.beats.size() && k < beat_at.size() && (packet.complete || k < packet.written); ++k) {
        if (int64_t(p.beats[k].cycle - base) != beat_at[k]) {
          env.fail(what + ": entry " + num(long(k)) + " left " + num(long(p.beats[k].cycle - base)) +
                   " cycles after the last layer vector, " + num(long(beat_at[k])) + " in the reference run");
          break;
        }
      }
    }
    const mtr::DlResetOutcome out = mtr::dl_soft_reset(m.b.sz, {packet});
    const std::vector<mtr::DlBeat>& want = out.packets[0];
    bool same = got.empty() ? want.empty() : got[0].beats.size() == want.size();
    for (size_t k = 0; same && k < want.size(); ++k) same = same_dl(want[k], got[0].beats[k]);
    if (!same) {
      env.fail(what + ": DL packet of " + num(got.empty() ? 0 : long(got[0].beats.size())) +
               " entries differs from the model's " + (packet.complete ? "whole packet" : "cut packet"));
    }
    whole[size_t(run)] = packet.complete ? 1 : 0;
    const int status = out.status[0];
    if (status == mtr::ST_OK) ++done;
    if (status == mtr::ST_RESET) ++resets;
    m.b.expect_completion(t, mtr::completion_entry(job.job.desc.tag, status, mtr::JOB_DL, 0), what);
    env.note(what + ": pready at cycle " + num(long(reset_at)) + ", packet " +
             (got.empty() ? std::string("none") : num(long(got[0].beats.size())) + " entries") + ", entry expected " +
             (status == mtr::ST_OK ? "OK" : "RESET"));
    m.b.check_completions(t, 4000);
    if ((env.read(kHostTenRst) >> t) & 1) env.fail(what + ": soft reset still in progress");
    m.banks[t].reset();
  }
  env.lay.on_accept = nullptr;

  // Whole from the TLAST cycle back to some offset, cut before it
  if (whole[0] != 1) env.fail("the reference run gave no whole packet");
  if (whole[1] != 1) env.fail("a reset in the TLAST cycle cut the packet");
  if (whole[kRuns - 1] != 0) env.fail("a reset ten cycles before TLAST left the packet whole");
  for (int run = 2; run < kRuns; ++run) {
    if (whole[size_t(run)] == 1 && whole[size_t(run - 1)] == 0) {
      env.fail("whole packet at offset " + num(run - 1) + " after a cut one at offset " + num(run - 2));
    }
  }
  const uint32_t ok = env.read(tenant_reg(t, kCntDone));
  const uint32_t aborted = env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_RESET));
  if (ok != uint32_t(done)) env.fail("CNT_DONE " + num(ok) + ", expected " + num(done));
  if (aborted != uint32_t(resets)) env.fail("CNT_ABORT_6 " + num(aborted) + ", expected " + num(resets));
  check_clean(m, t, {mtr::ST_RESET});
}

// UL JOB SIXTEEN JOBS AFTER ANOTHER WITH ITS JOB ID
// Job A runs with CFG_LLR_SCALE 0x60, and 0x1A0 is committed at the next slot
// strobe. Fifteen UL jobs whose layer count differs from the bank end at the
// head with MALFORMED, so no header reaches the demapper, and job B then
// takes A's job id. B starts a job and must use 0x1A0.
void test_job_id_wrap_ul(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 4;
  // Noisy enough that the LLRs at the larger scale do not all saturate
  m.noise_std = 1200.0;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.nprb = nprb;
    c.llr_scale = 0x0060;
    c.ul_deadline = uint16_t(2 * kSym);
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 89 + 1);
  mtr::DemapScale demap(m.b.sz);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob est = m.make_est(t, s1, kLay, 0xF, 0, nprb, rng);
  m.start_est(t, est, true);
  m.finish_est({{t, &est}}, 100000);

  // Job A
  std::vector<Stream> jobs;
  jobs.reserve(2);
  jobs.push_back(m.make_ul(t, est, s1, kSymsPerSlot - 1, 0, nprb, mtr::MOD_QAM64, rng));
  jobs.push_back(m.make_ul(t, est, s2, kSymsPerSlot - 1, 0, nprb, mtr::MOD_QAM256, rng));
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const int jid_a = m.b.admitted[t] % 16;
  mtr::TenantCfg job_cfg = m.b.cfg[t];
  job_cfg.llr_scale = demap.batch(t, true, m.b.cfg[t].llr_scale);
  jobs[0].job.expected = mtr::ul_job(m.b.sz, jobs[0].job.desc, job_cfg, est.bank, jobs[0].job.y, t);
  expect_and_push(m, jobs[0]);
  m.schedule(jobs[0], env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(4) * kSym);
  m.b.check_completions(t, 20000);
  for (size_t k = 1; k < mtr::job_batch_list(jobs[0].job.desc, m.b.cfg[t]).size(); ++k) {
    demap.batch(t, false, m.b.cfg[t].llr_scale);
  }

  // New scale committed at the slot strobe
  const uint16_t old_scale = m.b.cfg[t].llr_scale;
  m.b.cfg[t].llr_scale = 0x01A0;
  m.b.write_config(t);
  slot_strobe_soon(m);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");

  // Fifteen jobs that end at the head
  push_malformed_wrap(env, m, t, jobs[1].job.desc, 1, 12, mtr::JOB_UL, "UL", jid_a);

  // Job B with A's job id
  if (m.b.admitted[t] % 16 != jid_a) env.fail("job B does not take the job id of job A");
  job_cfg = m.b.cfg[t];
  job_cfg.llr_scale = demap.batch(t, true, m.b.cfg[t].llr_scale);
  jobs[1].job.expected = mtr::ul_job(m.b.sz, jobs[1].job.desc, job_cfg, est.bank, jobs[1].job.y, t);
  mtr::TenantCfg stale = job_cfg;
  stale.llr_scale = old_scale;
  if (mtr::ul_job(m.b.sz, jobs[1].job.desc, stale, est.bank, jobs[1].job.y, t).beats == jobs[1].job.expected.beats) {
    env.fail("the two LLR scales give the same LLRs, the test cannot see a wrong one");
  }
  env.note("job B takes job id " + num(jid_a) + " of job A and LLR scale " + hex32(job_cfg.llr_scale));
  const std::vector<mtr::Beat> stale_beats = mtr::ul_job(m.b.sz, jobs[1].job.desc, stale, est.bank, jobs[1].job.y, t).beats;
  expect_and_push(m, jobs[1]);
  m.schedule(jobs[1], env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(4) * kSym);
  if (!m.b.received_log[t].empty() && same_llr(stale_beats, m.b.received_log[t].back())) {
    env.note("job B's packet is the model's packet with the old LLR scale " + hex32(old_scale));
  }
  m.b.check_completions(t, 20000);
  check_clean(m, t, {mtr::ST_MALFORMED});
  const uint32_t malformed = env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_MALFORMED));
  if (malformed != 15) env.fail("CNT_ABORT_1 " + num(malformed) + ", expected 15");
}

// DL JOB SIXTEEN JOBS AFTER ANOTHER WITH ITS JOB ID
// The same for the DL gains: job A runs with the committed gains, new gains
// are committed, so a copy is pending, fifteen DL jobs end at the head with
// MALFORMED, and job B with A's job id must copy and use the new gains. Its
// power report must equal the model's.
void test_job_id_wrap_dl(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 4;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
    c.dl_gain.assign(size_t(kAnt), 0x00004000u);
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 91 + 1);
  mtr::DlGains gains(m.b.sz);
  gains.commit(t);  // the bring-up commit
  mtr::DlOut model(m.b.sz);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob zf = m.make_est(t, s1, kLay, 0xF, 0, nprb, rng, mtr::KIND_ZF);
  m.start_est(t, zf, true);
  m.finish_est({{t, &zf}}, 100000);

  std::vector<DlStream> jobs;
  jobs.reserve(2);
  jobs.push_back(make_dl(m, t, zf, s2, 1, 0, nprb, kLay, rng));
  jobs.push_back(make_dl(m, t, zf, s2, kSymsPerSlot - 1, 0, nprb, kLay, rng));
  mtr::TenantCfg shadow = m.b.cfg[t];
  auto predict = [&](DlStream& s) {
    const std::vector<uint32_t> g = gains.first_vector(t, true, shadow);
    s.job.expected = mtr::dl_job(m.b.sz, s.job.desc, mtr::with_gains(shadow, g), zf.bank, s.job.s, t);
    const size_t total = s.job.s.size();
    for (size_t i = 0; i < total; ++i) model.step(t, m.b.admitted[t] % 16, i == 0, i + 1 == total, s.job.expected.precoded[i], g);
    return g;
  };

  // Job A with the gains of the bring-up
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  const int jid_a = m.b.admitted[t] % 16;
  const std::vector<uint32_t> g1 = predict(jobs[0]);
  expect_and_push(m, jobs[0]);
  m.b.schedule_dl(t, jobs[0].job, env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(4) * kSym);
  m.b.check_completions(t, 20000);

  // New gains committed at the slot strobe, the copy pending
  for (int a = 0; a < kAnt; a += 3) shadow.dl_gain[size_t(a)] = 0x00007000u;
  for (int a = 1; a < kAnt; a += 3) shadow.dl_gain[size_t(a)] = 0x10002800u;
  m.b.cfg[t] = shadow;
  m.b.write_config(t);
  slot_strobe_soon(m);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");
  gains.commit(t);

  // Fifteen jobs that end at the head
  push_malformed_wrap(env, m, t, jobs[1].job.desc, 2, 11, mtr::JOB_DL, "DL", jid_a);

  // Job B with A's job id
  if (m.b.admitted[t] % 16 != jid_a) env.fail("job B does not take the job id of job A");
  const std::vector<uint32_t> g2 = predict(jobs[1]);
  if (g2 == g1) env.fail("the model's job B keeps the old gains");
  const mtr::DlResult stale = mtr::dl_job(m.b.sz, jobs[1].job.desc, mtr::with_gains(shadow, g1), zf.bank, jobs[1].job.s, t);
  if (stale.beats == jobs[1].job.expected.beats) env.fail("the two gain sets give the same samples, the test cannot see a wrong one");
  env.note("job B takes job id " + num(jid_a) + " of job A, gain of antenna 0 " + hex32(g2[0]) + " expected");
  expect_and_push(m, jobs[1]);
  m.b.schedule_dl(t, jobs[1].job, env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(4) * kSym);
  if (!m.b.dl_log[t].empty()) {
    const DlRxPacket& p = m.b.dl_log[t].back();
    bool same = p.beats.size() == stale.beats.size();
    for (size_t k = 0; same && k < p.beats.size(); ++k) same = same_dl(stale.beats[k], p.beats[k]);
    if (same) env.note("job B's packet is the model's packet with the gains of job A");
  }
  m.b.check_completions(t, 20000);
  m.b.check_dl_registers(t, model, "after job B");
  check_clean(m, t, {mtr::ST_MALFORMED});
  const uint32_t malformed = env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_MALFORMED));
  if (malformed != 15) env.fail("CNT_ABORT_1 " + num(malformed) + ", expected 15");
}

// DL POWER SUM OF AN ABORTED JOB, SIXTEEN JOBS BEFORE ONE WITH ITS JOB ID
// Job A gets the layer vectors of its first batch only and ends with DEADLINE
// at L(t), so its power sum is partial and never latched. Fifteen DL jobs end
// MALFORMED at the head, and job B then takes A's job id. B's DL_POWER_a must
// be the model's sum over B's own samples. The report that B would give with
// A's partial sum carried in is computed as well and must differ, so the test
// can see a sum that does not restart at B.
void test_dl_power_wrap(Env& env) {
  Multi m(env);
  const int t = 0;
  const int nprb = 8;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = nprb;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
  });
  env.watchdog_cycles = 20 * kSym;
  env.dl.stall_prob = 0.0;
  mtr::Rng rng(env.seed * 93 + 1);
  mtr::DlOut model(m.b.sz);
  mtr::DlOut carried(m.b.sz);  // B's first vector without the restart
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob zf = m.make_est(t, s1, kLay, 0xF, 0, nprb, rng, mtr::KIND_ZF);
  m.start_est(t, zf, true);
  m.finish_est({{t, &zf}}, 100000);

  std::vector<DlStream> jobs;
  jobs.reserve(2);
  jobs.push_back(make_dl(m, t, zf, s2, 1, 0, nprb, kLay, rng));
  jobs.push_back(make_dl(m, t, zf, s2, kSymsPerSlot - 1, 0, nprb, kLay, rng));
  DlStream& a = jobs[0];
  DlStream& b = jobs[1];
  const std::vector<mtr::Batch> batches = mtr::job_batch_list(a.job.desc, m.b.cfg[t]);
  if (batches.size() < 2) env.fatal("job A has a single batch, so no abort leaves a partial sum");
  const size_t kept = size_t(batches[0].nvec);

  // Job A, first batch only, then its deadline
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  a.jid = m.b.admitted[t] % 16;
  const int jid_a = a.jid;
  const std::vector<mtr::CVec> head(a.job.s.begin(), a.job.s.begin() + long(kept));
  const mtr::DlResult cut = mtr::dl_job(m.b.sz, a.job.desc, m.b.cfg[t], zf.bank, head, t, mtr::ST_DEADLINE);
  m.b.expect_dl(t, a.name + " (deadline)", cut.beats);
  m.b.expect_completion(t, cut.completion, a.name);
  m.b.push_ok(t, a.job.desc);
  const uint64_t entries_before = env.dl.tenant_entries[t];
  m.b.schedule_dl(t, a.job, env.cycle() + 16, 0.5, kept);
  if (!env.wait_until([&] { return env.dl.tenant_entries[t] >= entries_before + kept; }, 4000, "first batch of job A on dl_ant_m")) {
    return;
  }
  env.step(200);
  env.advance_to(s2, 1);
  env.strobe_in(kHold);
  run_to_end(m, uint64_t(4) * kSym);
  m.b.check_completions(t, 20000);
  const std::vector<uint32_t> log = m.b.read_error_log(t);
  const uint32_t want = mtr::error_entry(kElJob, mtr::ST_DEADLINE, a.job.desc.tag, (mtr::JOB_DL << 4) | jid_a);
  if (log.size() != 1 || log[0] != want) {
    env.fail("error log after job A: " + (log.empty() ? std::string("empty") : hex32(log[0])) + ", expected " + hex32(want) + ", " +
             num(long(log.size())) + " entries");
  }
  account_dl(m, model, a, kept);
  account_dl(m, carried, a, kept);
  m.b.check_dl_registers(t, model, "after job A");

  // Fifteen jobs that end at the head
  push_malformed_wrap(env, m, t, b.job.desc, 2, 11, mtr::JOB_DL, "DL", jid_a);

  // Job B with A's job id
  if (m.b.admitted[t] % 16 != jid_a) env.fail("job B does not take the job id of job A");
  expect_and_push(m, b);
  m.b.schedule_dl(t, b.job, env.cycle() + 16, 0.5);
  run_to_end(m, uint64_t(4) * kSym);
  m.b.check_completions(t, 20000);
  account_dl(m, model, b, b.job.s.size());
  std::vector<uint32_t> gains;
  for (int k = 0; k < m.b.sz.ant; ++k) gains.push_back(mtr::dl_gain(m.b.cfg[t], k));
  const size_t total = b.job.s.size();
  for (size_t k = 0; k < total; ++k) carried.step(t, b.jid, false, k + 1 == total, b.job.expected.precoded[k], gains);

  // The report with A's partial sum must differ from B's own.
  int differ = 0;
  int reported_carried = 0;
  for (int k = 0; k < m.b.sz.ant; ++k) {
    differ += carried.power(t, k) != model.power(t, k);
    reported_carried += env.read(tenant_reg(t, kDlPower + 4 * uint32_t(k))) == carried.power(t, k);
  }
  env.note("job B takes job id " + num(jid_a) + " of job A after " + num(long(kept)) + " counted vectors of A; antenna 0 DL_POWER " +
           num(long(model.power(t, 0))) + " expected, " + num(long(carried.power(t, 0))) + " with A's partial sum, " +
           num(differ) + " of " + num(m.b.sz.ant) + " antennas differ");
  if (differ == 0) env.fail("A's partial sum changes no report of B, the test cannot see a sum carried into B");
  if (reported_carried == m.b.sz.ant) env.note("every DL_POWER_a of B carries the partial sum of job A");
  m.b.check_dl_registers(t, model, "after job B");
  check_clean(m, t, {mtr::ST_MALFORMED, mtr::ST_DEADLINE});
  const uint32_t malformed = env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_MALFORMED));
  if (malformed != 15) env.fail("CNT_ABORT_1 " + num(malformed) + ", expected 15");
  const uint32_t late = env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_DEADLINE));
  if (late != 1) env.fail("CNT_ABORT_2 " + num(late) + ", expected 1");
}

// DL RECORD WHOSE HEADER READ FAULTS BETWEEN TWO BATCHES OF AN UL JOB
// An MMSE bank of two groups and a ZF bank of three are built, and the
// partition then shrinks with the tenant disabled, so that the ZF bank starts
// lower and its third record lies past the new limit. UL job U starts at
// CFG_LLR_SCALE 0x60 with its first batch, 0x1A0 is committed at the next slot
// strobe, and DL job F, whose only record is that third one, runs before U's
// second batch. F must end with PARTITION and leave no packet, and every LLR
// of U must take 0x60, the scale of its own first header.
void test_dl_fault_scale(Env& env) {
  Multi m(env);
  const int t = 0;
  const int rec = m.b.sz.rec_words();
  const int zf_groups = 3;
  const int ul_prbs = 8;
  m.noise_std = 1200.0;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = 4 * zf_groups;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
    c.llr_scale = 0x0060;
    c.ul_deadline = uint16_t(8 * kSym);
    c.cmem_limit = c.cmem_base + 2 * zf_groups * rec;
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 97 + 5);
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob mmse = m.make_est(t, s1, kLay, 0xF, 0, ul_prbs, rng);
  m.start_est(t, mmse, true);
  m.finish_est({{t, &mmse}}, 100000);
  EstJob zf = m.make_est(t, s2, kLay, 0xF, 0, 4 * zf_groups, rng, mtr::KIND_ZF);
  m.start_est(t, zf, true);
  m.finish_est({{t, &zf}}, 100000);

  // Partition of two records a bank
  m.b.enable(0);
  const uint32_t limit = uint32_t(m.b.cfg[t].cmem_base + 2 * 2 * rec);
  if (env.apb(true, host_tenant_reg(t, kHostCmemLimit), limit).slverr) env.fail("CMEM_LIMIT of an idle disabled tenant refused");
  m.b.cfg[t].cmem_limit = int(limit);
  m.b.enable(1u << t);
  if (env.read(kHostTenEn) != (1u << t)) env.fail("tenant not enabled again after the CMEM_LIMIT write");

  Stream u = m.make_ul(t, mmse, s1, kSymsPerSlot - 1, 0, ul_prbs, mtr::MOD_QAM64, rng);
  DlStream f = make_dl(m, t, zf, s2, 1, 4 * (zf_groups - 1), 4, kLay, rng);
  const std::vector<mtr::Batch> ul_batches = mtr::job_batch_list(u.job.desc, m.b.cfg[t]);
  const std::vector<mtr::Batch> dl_batches = mtr::job_batch_list(f.job.desc, m.b.cfg[t]);
  if (ul_batches.size() < 2) env.fatal("job U has a single batch");

  // Bank and record addresses after the shrink, from the model's bank rules
  mtr::BankTable probe = m.banks[t];
  const int ul_bank = probe.bind(s1);
  const int dl_bank = probe.bind(s2);
  if (ul_bank != 0 || dl_bank != 1) env.fatal("U binds bank " + num(ul_bank) + " and F bank " + num(dl_bank) + ", expected 0 and 1");
  const int bundle = 2 << m.b.cfg[t].bundle;
  const int header = mtr::BankTable::bank_base(m.b.cfg[t], 1) + rec * (dl_batches[0].group - zf.desc.prb0 / bundle);
  const int ul_end = mtr::BankTable::bank_base(m.b.cfg[t], 0) + rec * (ul_batches.back().group - mmse.desc.prb0 / bundle + 1);
  if (header < int(limit)) env.fatal("the header of F at word " + num(header) + " lies inside the partition");
  if (ul_end > int(limit)) env.fatal("the records of U end at word " + num(ul_end) + ", past the partition");

  // U at the scale of its first header, and the scale that must not reach it
  const uint16_t first_scale = m.b.cfg[t].llr_scale;
  const uint16_t next_scale = 0x01A0;
  u.job.expected = mtr::ul_job(m.b.sz, u.job.desc, m.b.cfg[t], mmse.bank, u.job.y, t);
  mtr::TenantCfg late = m.b.cfg[t];
  late.llr_scale = next_scale;
  const std::vector<mtr::Beat> late_beats = mtr::ul_job(m.b.sz, u.job.desc, late, mmse.bank, u.job.y, t).beats;
  if (late_beats == u.job.expected.beats) env.fail("the two LLR scales give the same LLRs, the test cannot see a wrong one");
  expect_and_push(m, u);
  m.b.expect_completion(t, mtr::completion_entry(f.job.desc.tag, mtr::ST_PARTITION, mtr::JOB_DL, 0), f.name + " (partition)");
  f.jid = m.b.admitted[t] % 16;
  m.b.push_ok(t, f.job.desc);

  // First batch of U before the commit
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  if (!env.wait_until([&] { return ((env.read(tenant_reg(t, kStatus)) >> 11) & 1) != 0; }, 4000, "U receiving")) return;
  const size_t half = size_t(ul_batches[1].first_vec);
  const uint64_t beats_before = env.sink.beats;
  send_vectors(env, t, u.job, 0, half);
  if (!env.wait_until([&] { return env.sink.beats > beats_before; }, 4000, "first LLR beat of U")) return;
  env.step(200);

  // New scale committed, then F
  m.b.cfg[t].llr_scale = next_scale;
  m.b.write_config(t);
  slot_strobe_soon(m);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");
  m.b.schedule_dl(t, f.job, env.cycle() + 16, 0.5);
  if (!env.wait_until([&] { return env.read(tenant_reg(t, kCntCmemFault)) != 0; }, 4000, "read fault of F's record")) return;
  env.step(100);

  // Rest of U
  send_vectors(env, t, u.job, half, u.job.y.size());
  run_to_end(m, uint64_t(4) * kSym);
  m.b.check_completions(t, 20000);
  if (!m.b.received_log[t].empty()) {
    const LlrPacket& p = m.b.received_log[t].back();
    size_t first = 0;
    const std::vector<mtr::Beat>& want = u.job.expected.beats;
    while (first < p.beats.size() && first < want.size() && same_beat(want[first], p.beats[first])) ++first;
    if (first < p.beats.size()) {
      size_t late_same = 0;
      for (size_t k = first + 1; k < p.beats.size() && k < late_beats.size(); ++k) late_same += same_beat(late_beats[k], p.beats[k]);
      env.note("U differs from beat " + num(long(first)) + " of " + num(long(p.beats.size())) + ", and " + num(long(late_same)) +
               " of the beats after it equal the model's packet at scale " + hex32(next_scale));
    }
  }

  // Faults of F's record
  const uint32_t faults = env.read(tenant_reg(t, kCntCmemFault));
  if (faults != uint32_t(rec)) env.fail("CNT_CMEM_FAULT " + num(faults) + ", expected " + num(rec) + ", one per word of F's record");
  const std::vector<uint32_t> log = m.b.read_error_log(t);
  const uint32_t want = mtr::error_entry(kElCmem, 0, 0, header);
  if (log.empty() || log[0] != want) {
    env.fail("first error-log entry " + (log.empty() ? std::string("missing") : hex32(log[0])) + ", expected the read fault " + hex32(want) +
             " of F's header");
  }
  env.note("U at scale " + hex32(first_scale) + ", F's header at word " + num(header) + " past the limit " + num(long(limit)) + ", " +
           num(faults) + " read faults");
  check_clean(m, t, {mtr::ST_PARTITION});
  const uint32_t partition = env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_PARTITION));
  if (partition != 1) env.fail("CNT_ABORT_5 " + num(partition) + ", expected 1");
}


// DL HEADER BETWEEN TWO UL JOBS
// An MMSE bank of two groups and a ZF bank of three are built. With fault set, the partition then
// shrinks as in dl_fault_scale, so that the ZF bank's third record lies past the new limit. UL job
// U1 runs whole at CFG_LLR_SCALE 0x60, 0x1A0 is committed at the next slot strobe, DL job F over
// the third group runs, and UL job U2 follows. Every LLR of U1 must take 0x60, and U2's own first
// header must sample 0x1A0 for both of its batches. With fault F ends with PARTITION and leaves no
// packet, and without it F's record is valid and its antenna vectors must match the model.
void run_fault_between(Env& env, bool fault) {
  Multi m(env);
  const int t = 0;
  const int rec = m.b.sz.rec_words();
  const int zf_groups = 3;
  const int ul_prbs = 8;
  const std::string variant = fault ? "faulted DL header" : "valid DL header";
  m.noise_std = 1200.0;
  m.bring_up(1u << t, kSym, [&](int, mtr::TenantCfg& c) {
    c.kinds = 0xF;
    c.nprb = 4 * zf_groups;
    c.zf_sigma2 = 1u << 31;
    c.zf_power = 1u << 29;
    c.dl_lead = 0;
    c.llr_scale = 0x0060;
    c.ul_deadline = uint16_t(8 * kSym);
    c.cmem_limit = c.cmem_base + 2 * zf_groups * rec;
  });
  env.watchdog_cycles = 20 * kSym;
  mtr::Rng rng(env.seed * 101 + (fault ? 7 : 9));
  const int s1 = (env.slot() + 1) & 0xFF;
  const int s2 = (s1 + 1) & 0xFF;
  EstJob mmse = m.make_est(t, s1, kLay, 0xF, 0, ul_prbs, rng);
  m.start_est(t, mmse, true);
  m.finish_est({{t, &mmse}}, 100000);
  EstJob zf = m.make_est(t, s2, kLay, 0xF, 0, 4 * zf_groups, rng, mtr::KIND_ZF);
  m.start_est(t, zf, true);
  m.finish_est({{t, &zf}}, 100000);

  // Partition of two records a bank
  uint32_t limit = uint32_t(m.b.cfg[t].cmem_limit);
  if (fault) {
    m.b.enable(0);
    limit = uint32_t(m.b.cfg[t].cmem_base + 2 * 2 * rec);
    if (env.apb(true, host_tenant_reg(t, kHostCmemLimit), limit).slverr) env.fail("CMEM_LIMIT of an idle disabled tenant refused");
    m.b.cfg[t].cmem_limit = int(limit);
    m.b.enable(1u << t);
    if (env.read(kHostTenEn) != (1u << t)) env.fail("tenant not enabled again after the CMEM_LIMIT write");
  }

  Stream u1 = m.make_ul(t, mmse, s1, kSymsPerSlot - 2, 0, ul_prbs, mtr::MOD_QAM64, rng);
  Stream u2 = m.make_ul(t, mmse, s1, kSymsPerSlot - 1, 0, ul_prbs, mtr::MOD_QAM16, rng);
  DlStream f = make_dl(m, t, zf, s2, 1, 4 * (zf_groups - 1), 4, kLay, rng);
  const std::vector<mtr::Batch> ul_batches = mtr::job_batch_list(u2.job.desc, m.b.cfg[t]);
  const std::vector<mtr::Batch> dl_batches = mtr::job_batch_list(f.job.desc, m.b.cfg[t]);
  if (ul_batches.size() < 2) env.fatal("job U2 has a single batch");
  mtr::BankTable probe = m.banks[t];
  if (probe.bind(s1) != 0 || probe.bind(s2) != 1) env.fatal("the UL jobs and F do not bind banks 0 and 1");
  const int bundle = 2 << m.b.cfg[t].bundle;
  const int header = mtr::BankTable::bank_base(m.b.cfg[t], 1) + rec * (dl_batches[0].group - zf.desc.prb0 / bundle);
  if (fault && header < int(limit)) env.fatal("the header of F at word " + num(header) + " lies inside the partition");
  if (!fault && header + rec > int(limit)) env.fatal("the record of F at word " + num(header) + " lies past the partition");

  // U1 at the old scale, U2 at the new one, and the packets of the other scale that must not come
  const uint16_t old_scale = m.b.cfg[t].llr_scale;
  const uint16_t new_scale = 0x01A0;
  mtr::TenantCfg at_new = m.b.cfg[t];
  at_new.llr_scale = new_scale;
  u1.job.expected = mtr::ul_job(m.b.sz, u1.job.desc, m.b.cfg[t], mmse.bank, u1.job.y, t);
  u2.job.expected = mtr::ul_job(m.b.sz, u2.job.desc, at_new, mmse.bank, u2.job.y, t);
  const std::vector<mtr::Beat> u1_new = mtr::ul_job(m.b.sz, u1.job.desc, at_new, mmse.bank, u1.job.y, t).beats;
  const std::vector<mtr::Beat> u2_old = mtr::ul_job(m.b.sz, u2.job.desc, m.b.cfg[t], mmse.bank, u2.job.y, t).beats;
  if (u1_new == u1.job.expected.beats || u2_old == u2.job.expected.beats) {
    env.fail(variant + ": the two LLR scales give the same LLRs, the test cannot see a wrong one");
  }
  expect_and_push(m, u1);
  if (fault) {
    m.b.expect_completion(t, mtr::completion_entry(f.job.desc.tag, mtr::ST_PARTITION, mtr::JOB_DL, 0), f.name + " (partition)");
    f.jid = m.b.admitted[t] % 16;
    m.b.push_ok(t, f.job.desc);
  } else {
    expect_and_push(m, f);
  }
  expect_and_push(m, u2);

  // U1 whole before the commit
  env.advance_to(s1, kSymsPerSlot - 1);
  env.strobe_in(kHold);
  if (!env.wait_until([&] { return ((env.read(tenant_reg(t, kStatus)) >> 11) & 1) != 0; }, 4000, "U1 receiving")) return;
  send_vectors(env, t, u1.job, 0, u1.job.y.size());
  if (!env.wait_until(
          [&] {
            m.b.check_packets();
            return !m.b.received_log[t].empty();
          },
          8000, "packet of U1")) {
    return;
  }
  env.step(200);

  // New scale committed, then F
  m.b.cfg[t].llr_scale = new_scale;
  m.b.write_config(t);
  slot_strobe_soon(m);
  if (env.read(tenant_reg(t, kCommit)) & 1) env.fail("COMMIT still set after the slot strobe");
  const uint32_t faults_before = env.read(tenant_reg(t, kCntCmemFault));
  m.b.schedule_dl(t, f.job, env.cycle() + 16, 0.5);
  if (fault) {
    if (!env.wait_until([&] { return env.read(tenant_reg(t, kCntCmemFault)) != faults_before; }, 4000, "read fault of F's record")) return;
  } else {
    if (!env.wait_until(
            [&] {
              m.b.check_packets();
              return !m.b.dl_log[t].empty();
            },
            8000, "DL packet of F")) {
      return;
    }
  }
  env.step(100);

  // U2 from its first header on
  if (!env.wait_until([&] { return ((env.read(tenant_reg(t, kStatus)) >> 11) & 1) != 0; }, 4000, "U2 receiving")) return;
  send_vectors(env, t, u2.job, 0, u2.job.y.size());
  run_to_end(m, uint64_t(4) * kSym);
  m.b.check_completions(t, 20000);
  for (size_t k = 0; k < m.b.received_log[t].size() && k < 2; ++k) {
    const LlrPacket& p = m.b.received_log[t][k];
    const std::vector<mtr::Beat>& other = k == 0 ? u1_new : u2_old;
    if (same_llr(other, p)) {
      env.note(variant + (k == 0 ? ": U1 carries the LLRs of scale " + hex32(new_scale) : ": U2 carries the LLRs of scale " + hex32(old_scale)));
    }
  }

  const uint32_t faults = env.read(tenant_reg(t, kCntCmemFault)) - faults_before;
  if (faults != uint32_t(fault ? rec : 0)) {
    env.fail(variant + ": CNT_CMEM_FAULT rose by " + num(faults) + ", expected " + num(fault ? rec : 0));
  }
  env.note(variant + ": U1 at scale " + hex32(old_scale) + ", U2 at " + hex32(new_scale) + ", F's header at word " + num(header) +
           ", limit " + num(long(limit)) + ", " + num(faults) + " read faults");
  check_clean(m, t, fault ? std::vector<int>{mtr::ST_PARTITION} : std::vector<int>{});
  const uint32_t partition = env.read(tenant_reg(t, kCntAbort + 4 * mtr::ST_PARTITION));
  if (partition != (fault ? 1u : 0u)) env.fail(variant + ": CNT_ABORT_5 " + num(partition) + ", expected " + num(fault ? 1 : 0));
}

void test_dl_fault_scale_first(Env& env) {
  run_fault_between(env, true);
  run_fault_between(env, false);
}

}  // namespace

const std::vector<TestCase>& end_tests() {
  static const std::vector<TestCase> tests = {
      {"reset_closed_ul", test_reset_closed_ul},
      {"reset_closed_dl", test_reset_closed_dl},
      {"job_id_wrap_ul", test_job_id_wrap_ul},
      {"job_id_wrap_dl", test_job_id_wrap_dl},
      {"dl_power_wrap", test_dl_power_wrap},
      {"dl_fault_scale", test_dl_fault_scale},
      {"dl_fault_scale_first", test_dl_fault_scale_first},
  };
  return tests;
}

}  // namespace tb
