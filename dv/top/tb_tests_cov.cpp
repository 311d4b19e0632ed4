#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "tb_flow.h"
#include "tb_plan.h"
#include "tb_tests.h"

namespace tb {

namespace {

using mtr::MOD_QAM16;
using mtr::MOD_QAM256;
using mtr::MOD_QAM64;
using mtr::MOD_QPSK;

// PUSH CODES AND WINDOW EDGES AT ANY BUILD SIZE
// Every push is predicted by validate_push, its refusal checked against PSLVERR and the
// EL_PUSH entry. The admitted jobs wait behind an EST job for a later slot, so a soft
// reset ends them all with RESET in push order.
void test_cov_push_window(Env& env) {
  Flow f(env);
  mtr::AdmitState model;
  env.on_strobe = [&](int, int symbol, uint64_t) { model.strobe(symbol == 0); };
  const int rec = f.b.sz.rec_words();
  f.bring_up(24, mtr::BUN_4, [&](mtr::TenantCfg& c) {
    c.kinds = (1u << mtr::KIND_MMSE) | (1u << mtr::KIND_ADMM) | (1u << mtr::KIND_ZF);
    c.cmem_limit = 2 * 4 * rec;  // four records per bank
    c.fbud = 4;
    c.rsv = 400;
  });
  const int t = f.t;
  env.strobe_in(11400);
  env.step(200);
  const int s = env.slot();
  const int now = env.symbol();

  auto base = [&](int type) {
    mtr::Desc d;
    d.type = type;
    d.tag = f.next_tag++ & 0xFF;
    d.slot = (s + 1) & 0xFF;
    d.sym = 5;
    d.prb0 = 0;
    d.nprb = 1;
    d.mask = 0xF;
    d.layers = std::min(4, kLay);
    d.kind = type == mtr::JOB_DL ? mtr::KIND_ZF : mtr::KIND_MMSE;
    d.mod = MOD_QPSK;
    d.iter = 1;
    return d;
  };

  std::vector<mtr::Desc> admitted;
  int refused = 0;
  auto push = [&](const mtr::Desc& d, const std::string& what) {
    const int want = mtr::validate_push(f.b.sz, d, f.b.cfg[t], f.b.host, model);
    ApbResult r = f.b.push(t, d);
    if (r.slverr != (want != mtr::VE_NONE)) {
      env.fail(what + ": push " + (r.slverr ? "refused" : "admitted") + ", the model gives code " +
               std::to_string(want));
    }
    if (r.slverr) {
      ++refused;
      std::vector<uint32_t> log = f.b.read_error_log(t);
      const uint32_t entry = mtr::error_entry(kElPush, want, d.tag, d.type & 3);
      if (log.size() != 1 || log[0] != entry) {
        env.fail(what + ": error log " + (log.empty() ? std::string("empty") : hex32(log[0])) + ", expected " +
                 hex32(entry));
      }
    } else {
      admitted.push_back(d);
    }
    return want;
  };

  // The first EST job activates and claims a bank. It gets no estimates, and the second one
  // waits behind it at the head of the queue with everything pushed later.
  mtr::Desc est1 = base(mtr::JOB_EST);
  est1.nprb = 8;
  if (push(est1, "EST one slot ahead") != mtr::VE_NONE) env.fail("EST one slot ahead not admitted by the model");
  env.wait_until([&] { return (f.status() & 0x1F) == 0; }, 2000, "EST job active");
  model.queued = 0;
  mtr::Desc est2 = base(mtr::JOB_EST);
  est2.slot = (s + 2) & 0xFF;
  est2.nprb = 8;
  push(est2, "EST two slots ahead");

  // WINDOW EDGES
  mtr::Desc d = base(mtr::JOB_UL);
  d.slot = s;
  d.sym = now;
  push(d, "UL at the current symbol");
  d = base(mtr::JOB_UL);
  d.slot = s;
  d.sym = kSymsPerSlot - 1;
  push(d, "UL at the last symbol of the current slot");
  if (now > 0) {
    d = base(mtr::JOB_UL);
    d.slot = s;
    d.sym = now - 1;
    push(d, "UL one symbol back");
  }
  d = base(mtr::JOB_UL);
  d.slot = (s + 2) & 0xFF;
  d.sym = 13;
  push(d, "UL two slots ahead, last symbol");
  d = base(mtr::JOB_UL);
  d.slot = (s + 3) & 0xFF;
  d.sym = 0;
  push(d, "UL three slots ahead");
  d = base(mtr::JOB_DL);
  d.slot = s;
  d.sym = now;
  push(d, "DL at the current symbol");
  d = base(mtr::JOB_DL);
  d.slot = s;
  d.sym = now + 1;
  push(d, "DL at the next symbol");
  d = base(mtr::JOB_DL);
  d.slot = (s + 2) & 0xFF;
  d.sym = 0;
  push(d, "DL two slots ahead");
  d = base(mtr::JOB_EST);
  d.slot = s;
  push(d, "EST for the current slot");
  d = base(mtr::JOB_EST);
  d.slot = (s + 3) & 0xFF;
  push(d, "EST three slots ahead");

  // STATELESS CAUSES IN RULE ORDER
  d = base(3);
  push(d, "type 3");
  d = base(mtr::JOB_UL);
  d.prb0 = 20;
  d.nprb = 5;
  push(d, "PRB range past the carrier");
  d = base(mtr::JOB_UL);
  d.layers = kLay + 1;
  push(d, "layers above LAY");
  d = base(mtr::JOB_UL);
  d.mask = 0x1;
  d.layers = kAnt / 4 + 1;
  push(d, "more layers than one antenna group carries");
  d = base(mtr::JOB_UL);
  d.kind = mtr::KIND_ZF;
  push(d, "UL bound to a ZF bank");
  d = base(mtr::JOB_UL);
  d.kind = mtr::KIND_ADMM;
  d.iter = 9;
  push(d, "ADMM with K = 9");
  d = base(mtr::JOB_EST);
  d.nprb = 24;
  push(d, "EST bank above half the partition");
  d = base(mtr::JOB_UL);
  d.nprb = 24;
  push(d, "UL cost above RSV");
  d = base(mtr::JOB_EST);
  d.nprb = 12;
  push(d, "EST groups above the slot budget");

  // NO COMPLETION ROOM: one active EST job and 15 queued
  for (int k = 0; int(admitted.size()) < 16 && k < 32; ++k) {
    d = base(mtr::JOB_UL);
    d.slot = (s + 2) & 0xFF;
    d.sym = k % kSymsPerSlot;
    push(d, "UL job " + std::to_string(k) + " two slots ahead");
  }
  const uint32_t status = f.status();
  if ((status & 0x1F) != 15 || ((status >> 5) & 0x1F) != 16) env.fail("STATUS " + hex32(status) + " with 15 jobs queued");
  d = base(mtr::JOB_UL);
  d.slot = (s + 2) & 0xFF;
  push(d, "completion queue without room");

  // SOFT RESET: every admitted job ends with RESET in order
  env.write(kHostTenRst, 1u << t);
  env.wait_until([&] { return (env.read(kHostTenRst) & (1u << t)) == 0; }, 100, "end of the soft reset");
  for (const mtr::Desc& a : admitted) {
    f.b.expect_completion(t, mtr::completion_entry(a.tag, mtr::ST_RESET, a.type, 0),
                          "tag " + std::to_string(a.tag) + " at the soft reset");
  }
  f.wait_cq(unsigned(admitted.size()), 20000);
  std::vector<uint32_t> log = f.b.read_error_log(t);
  f.b.check_completions(t, 1000);
  if (log.size() != admitted.size()) {
    env.fail("error log holds " + std::to_string(log.size()) + " entries after the soft reset, expected " +
             std::to_string(admitted.size()) + " EL_JOB entries");
  }
  model.queued = 0;
  model.unpopped = 0;

  // QUEUE FULL: 16 UL jobs wait for the bind instant of slot s + 2, a later soft reset ends them
  admitted.clear();
  for (int k = 0; k < 16; ++k) {
    d = base(mtr::JOB_UL);
    d.slot = (s + 2) & 0xFF;
    d.sym = k % kSymsPerSlot;
    push(d, "queued UL job " + std::to_string(k));
  }
  d = base(mtr::JOB_UL);
  d.slot = (s + 2) & 0xFF;
  push(d, "queue full");
  env.write(kHostTenRst, 1u << t);
  env.wait_until([&] { return (env.read(kHostTenRst) & (1u << t)) == 0; }, 100, "end of the second soft reset");
  for (const mtr::Desc& a : admitted) {
    f.b.expect_completion(t, mtr::completion_entry(a.tag, mtr::ST_RESET, a.type, 0),
                          "tag " + std::to_string(a.tag) + " at the second soft reset");
  }
  f.wait_cq(unsigned(admitted.size()), 20000);
  f.b.check_completions(t, 1000);
  f.b.read_error_log(t);

  // A push while the soft reset lasts is refused.
  env.write(kHostTenRst, 1u << t);
  model.in_reset = true;
  d = base(mtr::JOB_UL);
  d.slot = (s + 2) & 0xFF;
  push(d, "push in soft reset");
  model.in_reset = false;
  if (f.counter(kCntRefused) != uint32_t(refused)) {
    env.fail("CNT_REFUSED " + std::to_string(f.counter(kCntRefused)) + ", expected " + std::to_string(refused));
  }
  env.note("pushes refused " + std::to_string(refused));
}

// 8- AND 16-PRB BUNDLES, JOBS INSIDE ONE GROUP, FLOORED GROUPS
// Every other group of the 8-PRB bank has two identical users, so the bank
// mixes floored and unfloored groups. The model gives the floor count of the
// EST entry and every LLR.
void test_cov_bundles_floor(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.bring_up(40, mtr::BUN_8, [&](mtr::TenantCfg& c) {
    c.llr_scale = 0x0040;
    c.floor = uint32_t(20.0 * f.noise_std * f.noise_std);
  });
  EstJob e = f.est(kLay, 0xF, 3, 33, layer_scale(kLay), [&](EstJob& j) {
    for (size_t g = 0; g < j.h.size(); g += 2) j.h[g] = f.b.identical_users(j.h[g], 0, 1);
  });
  if (e.bank.floored == 0 || e.bank.floored == int(e.h.size())) {
    env.fail("model floors " + std::to_string(e.bank.floored) + " of " + std::to_string(e.h.size()) + " groups");
  }
  f.ul_round(e, {{3, 33, MOD_QAM16, 0}, {5, 2, MOD_QAM256, 1}, {9, 14, MOD_QPSK, 2}});

  f.b.cfg[f.t].bundle = mtr::BUN_16;
  f.recommit();
  e = f.est(kLay, 0xF, 1, 38, layer_scale(kLay));
  f.ul_round(e, {{1, 38, MOD_QAM64, 0}, {17, 5, MOD_QAM256, 1}, {2, 13, MOD_QAM16, 2}});
  if (f.counter(kCntDrop) != 0) env.fail("CNT_DROP not zero");
}

// INGRESS OVERFLOW
// An egress partition of two beats never has room for a batch, so no vector
// leaves the antenna ring and the job overflows it. The packet is one all-zero
// beat with OVERFLOW.
void test_cov_overflow(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.sym_cycles = 4000;
  int ring = 0;
  f.bring_up(24, mtr::BUN_4, [&](mtr::TenantCfg& c) {
    const int q = mtr::turn_quantum(c.rsv);
    ring = mtr::ring_need(f.b.sz, c.rate, q, q, 1);
    c.aing_size = ring;
    c.egr_size = 2;
  });
  const int t = f.t;
  EstJob e = f.est(kLay, 0xF, 0, 24, layer_scale(kLay));
  std::vector<UlJob> jobs = f.make_round(e, {{0, 24, MOD_QPSK, 1}});
  UlJob& j = jobs[0];
  if (int(j.y.size()) <= ring) env.fail("job of " + std::to_string(j.y.size()) + " vectors fits the ring");
  f.push_round(jobs);
  f.bind_instant(e);
  const std::string name = "UL tag " + std::to_string(j.desc.tag) + " (overflow)";
  mtr::UlResult cut = mtr::ul_job(f.b.sz, j.desc, f.b.cfg[t], e.bank, {}, t, mtr::ST_OVERFLOW);
  f.b.expect_packet(t, name, cut, j.desc.layers, j.desc.mod);
  f.b.expect_completion(t, cut.completion, name);
  f.wait_receiving(20000);
  f.b.send_ul(t, j);
  env.wait_until([&] { return env.ant.idle(); }, 40000, "antenna vectors presented");
  f.b.drain(20000);
  f.wait_cq(1, 20000);
  f.b.check_completions(t, 1000);
  std::vector<uint32_t> log = f.b.read_error_log(t);
  const uint32_t want = mtr::error_entry(kElJob, mtr::ST_OVERFLOW, j.desc.tag, (mtr::JOB_UL << 4) | 1);
  if (std::find(log.begin(), log.end(), want) == log.end()) env.fail("no EL_JOB entry " + hex32(want));
  if (f.counter(kCntAbort + 4 * mtr::ST_OVERFLOW) != 1) env.fail("CNT_ABORT_3 not one");
}

// PARTITION FAULT AFTER A PARTITION SHRINKS
// The host may change a partition only while its tenant is neither enabled
// nor live, and the banks keep their state. A bank built in a large partition
// is read by an UL job after the partition shrank, and the job ends with
// PARTITION. A shrink while an EST job of the tenant is admitted is refused
// even with the tenant disabled, and that job then completes normally.
void test_cov_partition(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  const int rec = f.b.sz.rec_words();
  f.bring_up(32, mtr::BUN_4, [&](mtr::TenantCfg& c) { c.cmem_limit = 2 * 8 * rec; });
  const int t = f.t;
  // CMEM_LIMIT written with the tenant disabled; true when the write took.
  auto shrink = [&](int limit) {
    f.b.enable(0);
    const ApbResult r = env.apb(true, host_tenant_reg(t, kHostCmemLimit), uint32_t(limit));
    f.b.enable(1u << t);
    if (env.read(kHostTenEn) != (1u << t)) env.fail("tenant not enabled again after the CMEM_LIMIT write");
    if (!r.slverr) f.b.cfg[t].cmem_limit = limit;
    return !r.slverr;
  };
  auto cmem_entries = [&](const std::vector<uint32_t>& log, int code) {
    int n = 0;
    for (uint32_t entry : log) n += ((entry >> 4) & 0xF) == kElCmem && (entry & 0xF) == uint32_t(code);
    return n;
  };

  // Read fault: group 5 of the bank lies past a partition of four records.
  EstJob e = f.est(kLay, 0xF, 0, 32, layer_scale(kLay));
  if (!shrink(2 * 2 * rec)) env.fail("CMEM_LIMIT of a disabled tenant without admitted jobs refused");
  std::vector<UlJob> jobs = f.make_round(e, {{20, 4, MOD_QAM16, 2}});
  UlJob& j = jobs[0];
  f.push_round(jobs);
  f.bind_instant(e);
  std::string name = "UL tag " + std::to_string(j.desc.tag) + " (partition)";
  mtr::UlResult cut = mtr::ul_job(f.b.sz, j.desc, f.b.cfg[t], e.bank, {}, t, mtr::ST_PARTITION);
  f.b.expect_packet(t, name, cut, j.desc.layers, j.desc.mod);
  f.b.expect_completion(t, cut.completion, name);
  f.wait_receiving(20000);
  f.b.send_ul(t, j);
  env.wait_until([&] { return env.ant.idle(); }, 40000, "antenna vectors presented");
  f.b.drain(20000);
  f.wait_cq(1, 20000);
  f.b.check_completions(t, 1000);
  std::vector<uint32_t> log = f.b.read_error_log(t);
  if (cmem_entries(log, 0) == 0) env.fail("no EL_CMEM read fault entry");
  if (f.counter(kCntCmemFault) == 0) env.fail("CNT_CMEM_FAULT zero after the read fault");

  // Shrink while live: the EST job has claimed its bank, so the write is refused.
  f.b.read_host_error_log();
  EstJob w = f.est_push(kLay, 0xF, 0, 4, layer_scale(kLay));
  env.wait_until([&] { return (f.status() & 0x1F) == 0; }, 2000, "EST job active");
  if (shrink(rec)) env.fail("CMEM_LIMIT written while the tenant had an admitted EST job");
  if (env.read(host_tenant_reg(t, kHostCmemLimit)) != uint32_t(2 * 2 * rec)) env.fail("CMEM_LIMIT changed by a refused write");
  const std::vector<uint32_t> host_log = f.b.read_host_error_log();
  if (host_log.empty() || ((host_log[0] >> 4) & 0xF) != kElConfig) env.fail("no EL_CONFIG entry for the refused CMEM_LIMIT write");
  f.b.send_est(t, w);
  f.est_finish(w);
  if (cmem_entries(f.b.read_error_log(t), 1) != 0) env.fail("EL_CMEM write fault entry without a shrink");
}

// REGISTER PAGES AT ANY BUILD SIZE
// Sizes, interrupts, error-log overflow and the host-page refusals, with
// partitions taken from the build's own memory sizes.
void test_cov_registers(Env& env) {
  Bench b(env);
  b.reset();
  const uint32_t params = uint32_t(b.sz.ant | (b.sz.lay << 8) | (b.sz.ten << 16));
  if (env.read(kHostParams) != params) env.fail("HOST_PARAMS " + hex32(env.read(kHostParams)) + ", expected " + hex32(params));
  const mtr::HostCfg host_reset;
  if (env.read(kHostSymCycles) != host_reset.sym_cycles) env.fail("SYM_CYCLES after reset");
  if (env.read(kHostBacklog) != 0) env.fail("offset 0x028 reads non-zero after reset");
  if (env.read(kHostLockstepCount) != 0) env.fail("LOCKSTEP_COUNT after reset");
  env.write(host_tenant_reg(0, 0x06C), 0xFFFFFFFF);
  if (env.read(0x030) != 0 || env.read(0x3FC) != 0 || env.read(host_tenant_reg(0, 0x06C)) != 0) {
    env.fail("unlisted host offset reads non-zero");
  }

  // TENANT INTERRUPTS AND ERROR LOG
  // Pushes of a disabled tenant are refused, and each logs an EL_PUSH entry.
  const int t = 1;
  mtr::TenantCfg disabled;
  disabled.enabled = false;
  mtr::AdmitState st;
  auto refused_push = [&](int tag) {
    mtr::Desc d;
    d.type = mtr::JOB_UL;
    d.tag = tag;
    d.layers = 1;
    const int code = mtr::validate_push(b.sz, d, disabled, b.host, st);
    if (!b.push(t, d).slverr) env.fail("push of a disabled tenant admitted");
    return mtr::error_entry(kElPush, code, tag, mtr::JOB_UL);
  };
  env.write(tenant_reg(t, kIrqEnable), 0x1F);
  if (env.read(tenant_reg(t, kIrqEnable)) != 0x1F) env.fail("IRQ_ENABLE does not read back");
  if (env.dut->irq_tenant != 0) env.fail("irq_tenant high without an event");
  const uint32_t first = refused_push(7);
  if (!(env.read(tenant_reg(t, kIrqStatus)) & 2)) env.fail("IRQ_STATUS without the error bit");
  if (!((env.dut->irq_tenant >> t) & 1)) env.fail("irq_tenant low with an enabled error event");
  if (env.dut->irq_tenant & ~(1u << t)) env.fail("irq_tenant of another tenant high");
  env.write(tenant_reg(t, kIrqEnable), 0);
  if (env.dut->irq_tenant != 0) env.fail("irq_tenant high with the event disabled");
  env.write(tenant_reg(t, kIrqStatus), 2);
  if (env.read(tenant_reg(t, kIrqStatus)) & 2) env.fail("IRQ_STATUS error bit not cleared by W1C");
  if (env.read(tenant_reg(t, kErrCount)) != 1) env.fail("ERR_COUNT " + hex32(env.read(tenant_reg(t, kErrCount))));
  if (env.read(tenant_reg(t, kErrLog)) != first) env.fail("ERR_LOG entry, expected " + hex32(first));
  if (env.read(tenant_reg(t, kErrLog)) != 0) env.fail("ERR_LOG not empty after its only entry");

  // Seventeen refusals overflow the 16-entry log.
  std::vector<uint32_t> entries;
  for (int k = 0; k < 17; ++k) entries.push_back(refused_push(0x20 + k));
  const uint32_t count = env.read(tenant_reg(t, kErrCount));
  if (count != (0x80000000u | 16)) env.fail("ERR_COUNT " + hex32(count) + " after 17 entries");
  for (int k = 0; k < 16; ++k) {
    const uint32_t got = env.read(tenant_reg(t, kErrLog));
    if (got != entries[size_t(k)]) env.fail("ERR_LOG entry " + std::to_string(k) + " " + hex32(got) + ", expected " + hex32(entries[size_t(k)]));
    if (k == 0 && (env.read(tenant_reg(t, kErrCount)) >> 31)) env.fail("ERR_COUNT bit 31 kept after an ERR_LOG read");
  }
  if (env.read(tenant_reg(t, kCntRefused)) != 18) env.fail("CNT_REFUSED " + std::to_string(env.read(tenant_reg(t, kCntRefused))));

  // HOST PAGE
  b.default_tenant(0, 24, mtr::BUN_4);
  b.default_tenant(t, 24, mtr::BUN_4);
  const int half = b.sz.cmem_depth() / 2;
  b.cfg[0].cmem_limit = half;
  b.cfg[t].cmem_base = half - 8;  // overlaps tenant 0
  for (int u : {0, t}) {
    b.cfg[u].aing_base = b.cfg[u].ling_base = u == 0 ? 0 : 1024;
    b.cfg[u].aing_size = b.cfg[u].ling_size = 1024;
  }
  b.cfg[0].egr_size = 2048;
  b.cfg[t].egr_base = 2048;
  b.cfg[t].egr_size = 2048;
  b.cfg[0].rsv = b.cfg[t].rsv = uint16_t(b.host.sym_cycles / 2);
  b.setup_host(0);
  b.setup_host(t);
  env.write(kHostIrqEnable, 2);
  b.enable(1);
  ApbResult on = env.apb(true, kHostTenEn, 1u | (1u << t));
  if (!on.slverr) env.fail("TEN_EN with overlapping cmem partitions accepted");
  if (env.read(kHostTenEn) != 1) env.fail("TEN_EN changed by a refused write");
  if (!env.dut->irq_host) env.fail("irq_host low after a refused TEN_EN write");
  if ((env.read(kHostErrCount) & 0x1F) != 1) env.fail("HOST_ERR_COUNT " + hex32(env.read(kHostErrCount)));
  ApbResult locked = env.apb(true, host_tenant_reg(0, kHostRsv), 100);
  if (!locked.slverr) env.fail("host setting of an enabled tenant written");
  std::vector<uint32_t> host_log = b.read_host_error_log();
  if (host_log.size() != 2 || ((host_log[0] >> 4) & 0xF) != kElConfig || ((host_log[1] >> 4) & 0xF) != kElConfig ||
      ((host_log[0] >> 8) & 0xFF) != (1u | (1u << t)) || ((host_log[1] >> 8) & 0xFF) != 0) {
    env.fail("host error log " + std::to_string(host_log.size()) + " entries, first " +
             (host_log.empty() ? std::string("none") : hex32(host_log[0])));
  }
  env.write(kHostIrqStatus, 2);
  if (env.dut->irq_host) env.fail("irq_host high after W1C");
  b.cfg[t].cmem_base = half;
  b.cfg[t].cmem_limit = b.sz.cmem_depth();
  b.setup_host(t);
  if (env.apb(true, kHostTenEn, 1u | (1u << t)).slverr) env.fail("TEN_EN with disjoint partitions refused");
}

// SOFT RESETS SWEPT OVER AN EST BUILD AND UL ACTIVATIONS
// The reset lands at a different cycle of each job: while the group rows are
// in the Gram and LDL pipeline, while the job activates, and while an UL job
// binds and opens its packet. A job that had not ended takes RESET, and a
// packet with no beat on llr_m yet is discarded whole. A clean EST and UL
// round afterwards must equal the model.
void test_cov_reset_sweep(Env& env) {
  Flow f(env);
  f.noise_std = 300;
  f.sym_cycles = 4000;
  f.bring_up(16, mtr::BUN_4);
  const int t = f.t;
  auto soft_reset = [&]() {
    env.write(kHostTenRst, 1u << t);
    env.wait_until([&] { return (env.read(kHostTenRst) & (1u << t)) == 0; }, 100, "end of the soft reset");
  };
  auto pop_entry = [&](const std::string& what) {
    f.wait_cq(1, 20000);
    const uint32_t entry = env.read(tenant_reg(t, kCqHead));
    if (!(entry >> 31)) env.fail(what + ": no completion entry");
    return entry;
  };
  auto push_est = [&]() {
    // Late in a slot the deadline of the next slot's build could end the job first.
    if (env.symbol() >= kSymsPerSlot - 3) {
      env.advance_to((env.slot() + 1) & 0xFF, 0);
      env.strobe_in(f.sym_cycles);
    }
    mtr::Desc d;
    d.type = mtr::JOB_EST;
    d.tag = f.next_tag++ & 0xFF;
    d.slot = f.est_target();
    d.prb0 = 0;
    d.nprb = 16;
    d.mask = 0xF;
    d.layers = kLay;
    d.kind = mtr::KIND_MMSE;
    EstJob job = f.b.make_est(t, d, layer_scale(kLay));
    job.bank = mtr::est_job(f.b.sz, d, f.b.cfg[t], job.h);
    if (f.b.push_ok(t, d)) ++f.admitted;
    return job;
  };

  // EST rows accepted, reset 0 to 330 cycles after the last one
  int reset_count = 0;
  for (int k = 0; k < 12; ++k) {
    EstJob e = push_est();
    env.wait_until([&] { return (f.status() >> 10) & 1; }, 20000, "EST job active");
    f.b.send_est(t, e);
    env.wait_until([&] { return env.est.idle(); }, 20000, "rows accepted");
    env.step(30 * k);
    soft_reset();
    const std::string what = "EST tag " + std::to_string(e.desc.tag) + " reset " + std::to_string(30 * k) +
                             " cycles after its last row";
    const uint32_t entry = pop_entry(what);
    const uint32_t reset = mtr::completion_entry(e.desc.tag, mtr::ST_RESET, mtr::JOB_EST, 0);
    const uint32_t done = mtr::completion_entry(e.desc.tag, mtr::ST_OK, mtr::JOB_EST, e.bank.floored);
    if (entry == reset) {
      ++reset_count;
    } else if (entry == done) {
      ++f.completed_ok;
    } else {
      env.fail(what + ": entry " + hex32(entry) + ", expected " + hex32(reset) + " or " + hex32(done));
    }
  }
  env.note(std::to_string(reset_count) + " of 12 EST jobs ended by the soft reset");
  if (reset_count == 0) env.fail("no EST job was cut short by the soft reset");

  // EST jobs reset 0 to 10 cycles after the push: queued or activating, never ended
  for (int k = 0; k < 6; ++k) {
    EstJob e = push_est();
    env.step(2 * k);
    soft_reset();
    const uint32_t entry = pop_entry("EST push then reset");
    const uint32_t want = mtr::completion_entry(e.desc.tag, mtr::ST_RESET, mtr::JOB_EST, 0);
    if (entry != want) env.fail("EST reset " + std::to_string(2 * k) + " cycles after its push: entry " + hex32(entry) + ", expected " + hex32(want));
  }
  f.b.read_error_log(t);

  // UL jobs bound to a ready bank, reset 0 to 70 cycles after the push. A soft reset empties
  // both banks of the tenant, so every job gets a new bank.
  f.b.scored[t] = false;
  const size_t packets_before = f.b.received_log[t].size();
  for (int k = 0; k < 8; ++k) {
    EstJob bank = f.est(kLay, 0xF, 0, 16, layer_scale(kLay));
    f.bind_instant(bank);
    std::vector<UlJob> jobs = f.make_round(bank, {{0, 16, MOD_QAM16, kSymsPerSlot - 1}});
    f.push_round(jobs);
    env.step(10 * k);
    soft_reset();
    const uint32_t entry = pop_entry("UL push then reset");
    const uint32_t want = mtr::completion_entry(jobs[0].desc.tag, mtr::ST_RESET, mtr::JOB_UL, 0);
    if (entry != want) env.fail("UL reset " + std::to_string(10 * k) + " cycles after its push: entry " + hex32(entry) + ", expected " + hex32(want));
    f.b.read_error_log(t);
  }
  env.step(2000);
  f.b.check_packets();
  f.b.scored[t] = true;
  if (f.b.received_log[t].size() != packets_before) {
    env.fail(std::to_string(f.b.received_log[t].size() - packets_before) +
             " llr_m packets of UL jobs reset before any vector");
  }
  f.b.read_error_log(t);

  // A clean round after the resets
  EstJob e = f.est(kLay, 0xF, 0, 16, layer_scale(kLay));
  f.ul_round(e, {{0, 16, MOD_QAM64, 3}, {2, 9, MOD_QPSK, 4}});
  if (f.counter(kCntAbort + 4 * mtr::ST_RESET) != uint32_t(reset_count + 6 + 8)) {
    env.fail("CNT_ABORT_6 " + std::to_string(f.counter(kCntAbort + 4 * mtr::ST_RESET)) + ", expected " +
             std::to_string(reset_count + 6 + 8));
  }
}

}  // namespace

const std::vector<TestCase>& cov_tests() {
  static const std::vector<TestCase> tests = {
      {"cov_push_window", test_cov_push_window},
      {"cov_bundles_floor", test_cov_bundles_floor},
      {"cov_overflow", test_cov_overflow},
      {"cov_partition", test_cov_partition},
      {"cov_registers", test_cov_registers},
      {"cov_reset_sweep", test_cov_reset_sweep},
  };
  return tests;
}

}  // namespace tb
