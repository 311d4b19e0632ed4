#include <algorithm>
#include <cstdio>
#include <string>

#include "tb_flow.h"
#include "tb_tests.h"

namespace tb {

namespace {

// LATE PUSH REFUSAL AND THE EST GROUP BUDGET
// An EST push that passes the budget check and is then refused for a full
// queue or a full completion queue must charge nothing. After each refusal a
// push that fits only into an uncharged budget must be admitted, and one more
// group must then be refused with VE_FBUDGET.
void test_late_refusal(Env& env) {
  Flow f(env);
  mtr::AdmitState model;
  env.on_strobe = [&](int, int symbol, uint64_t) { model.strobe(symbol == 0); };
  const int budget = 4;
  f.bring_up(32, mtr::BUN_4, [&](mtr::TenantCfg& c) { c.fbud = budget; });
  const int t = f.t;

  // Stay inside one symbol away from the end of the slot, so the window and
  // the EST deadlines do not move while the pushes run.
  env.advance_to((env.slot() + 1) & 0xFF, 2);
  env.strobe_in(100000);
  const int s = env.slot();
  std::vector<mtr::Desc> admitted;
  int refused = 0;

  auto desc = [&](int type, int slot, int nprb) {
    mtr::Desc d;
    d.type = type;
    d.tag = f.next_tag++ & 0xFF;
    d.slot = slot & 0xFF;
    d.sym = type == mtr::JOB_EST ? 0 : 5;
    d.prb0 = 0;
    d.nprb = nprb;
    d.mask = 0xF;
    d.layers = std::min(4, kLay);
    d.kind = mtr::KIND_MMSE;
    d.mod = mtr::MOD_QPSK;
    return d;
  };
  auto push = [&](const mtr::Desc& d, int want, const std::string& what) {
    const int model_code = mtr::validate_push(f.b.sz, d, f.b.cfg[t], f.b.host, model);
    if (model_code != want) env.fail(what + ": the model gives code " + std::to_string(model_code) + ", the test expects " + std::to_string(want));
    ApbResult r = f.b.push(t, d);
    if (r.slverr != (model_code != mtr::VE_NONE)) {
      env.fail(what + ": push " + (r.slverr ? "refused" : "admitted") + ", the model gives code " +
               std::to_string(model_code));
    }
    if (r.slverr) {
      ++refused;
      std::vector<uint32_t> log = f.b.read_error_log(t);
      const uint32_t entry = mtr::error_entry(kElPush, model_code, d.tag, d.type & 3);
      if (log.size() != 1 || log[0] != entry) {
        env.fail(what + ": error log " + (log.empty() ? std::string("empty") : hex32(log[0])) + ", expected " +
                 hex32(entry));
      }
    } else {
      admitted.push_back(d);
    }
  };
  auto reset_and_pop = [&](const std::string& what) {
    env.write(kHostTenRst, 1u << t);
    env.wait_until([&] { return (env.read(kHostTenRst) & (1u << t)) == 0; }, 100, "end of the soft reset");
    for (const mtr::Desc& a : admitted) {
      f.b.expect_completion(t, mtr::completion_entry(a.tag, mtr::ST_RESET, a.type, 0),
                            "tag " + std::to_string(a.tag) + " " + what);
    }
    f.wait_cq(unsigned(admitted.size()), 20000);
    f.b.check_completions(t, 1000);
    f.b.read_error_log(t);
    admitted.clear();
    model.queued = 0;
    model.unpopped = 0;
  };
  const int group_prbs = 4;

  // QUEUE FULL: 16 UL jobs wait for the bind instant of slot s + 2
  for (int k = 0; k < 16; ++k) push(desc(mtr::JOB_UL, s + 2, 1), mtr::VE_NONE, "queued UL job " + std::to_string(k));
  push(desc(mtr::JOB_EST, s + 1, budget * group_prbs), mtr::VE_QFULL, "EST of a whole budget, queue full");
  reset_and_pop("at the first soft reset");
  push(desc(mtr::JOB_EST, s + 1, budget * group_prbs), mtr::VE_NONE, "EST of a whole budget after VE_QFULL");
  push(desc(mtr::JOB_EST, s + 1, group_prbs), mtr::VE_FBUDGET, "one group past the budget");

  // NO COMPLETION ROOM: the EST job above is active and 15 UL jobs wait behind it
  env.wait_until([&] { return (f.status() >> 10) & 1; }, 2000, "EST job active");
  model.queued = 0;
  for (int k = 0; k < 15; ++k) push(desc(mtr::JOB_UL, s + 2, 1), mtr::VE_NONE, "UL job " + std::to_string(k) + " behind the EST job");
  push(desc(mtr::JOB_EST, s + 2, budget * group_prbs), mtr::VE_CQ_ROOM, "EST of a whole budget, completion queue full");
  reset_and_pop("at the second soft reset");
  push(desc(mtr::JOB_EST, s + 2, budget * group_prbs), mtr::VE_NONE, "EST of a whole budget after VE_CQ_ROOM");
  push(desc(mtr::JOB_EST, s + 2, group_prbs), mtr::VE_FBUDGET, "one group past the budget of slot s + 2");
  reset_and_pop("at the last soft reset");

  if (f.counter(kCntRefused) != uint32_t(refused)) {
    env.fail("CNT_REFUSED " + std::to_string(f.counter(kCntRefused)) + ", expected " + std::to_string(refused));
  }
  env.note("pushes refused " + std::to_string(refused));
}

}  // namespace

const std::vector<TestCase>& sched_tests() {
  static const std::vector<TestCase> tests = {
      {"late_refusal", test_late_refusal},
  };
  return tests;
}

}  // namespace tb
