// LLR packing, credits, AXI hold rules, soft reset and ingress matching against a spec model.

#include <cinttypes>
#include <cstdio>
#include <algorithm>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vmtr_io.h"
#include "verilated.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = PARAM_TEN;
constexpr int kBeatW = kLay * 32;
constexpr int kBeatWords = kBeatW / 32;
constexpr int kLaneW = kAnt / 4 * 32;
constexpr int kAvecWords = kAnt;            // 32 bits per antenna
constexpr int kEgrCw = 13;
constexpr int kAingCw = 12;
constexpr int kLingCw = 12;
constexpr uint64_t kWatchdog = 400000;

constexpr int kRateA = 100;  // tenant 0, the slow consumer of the share case
constexpr int kRateB = 28;   // tenant 1

constexpr int kStOk = 0, kStDeadline = 2, kStOverflow = 3, kStLength = 4, kStReset = 6;

using Beat = std::vector<uint32_t>;  // kBeatWords words

struct Expected {
  Beat data;
  bool last;
  int user;
};

// Packet of one job from the spec: full beats, then the last beat by close kind.
std::deque<Expected> pack_packet(const std::vector<int>& llrs, int status, bool by_term) {
  std::deque<Expected> out;
  const size_t bits = llrs.size() * 6;
  size_t beats = by_term ? bits / kBeatW + 1 : (bits + kBeatW - 1) / kBeatW;
  if (beats == 0) beats = 1;
  for (size_t b = 0; b < beats; ++b) out.push_back({Beat(kBeatWords, 0), false, 0});
  for (size_t i = 0; i < llrs.size(); ++i) {
    for (int k = 0; k < 6; ++k) {
      if ((llrs[i] >> k) & 1) {
        size_t bit = 6 * i + k;
        out[bit / kBeatW].data[(bit % kBeatW) / 32] |= 1u << (bit % 32);
      }
    }
  }
  out.back().last = true;
  out.back().user = status;
  return out;
}

struct Job {
  int jid;
  int layers;
  int mod;
  int nvec;
  int sent = 0;
  int term_at = -1;          // vector index before which the job is closed by a term
  bool opened = false;
  uint64_t open_cycle = 0;
  std::vector<int> llrs;     // accepted LLRs
  size_t pushed = 0;         // beats already expected
};

// Expected beats of a job so far: full beats while open, the whole packet once closed.
void expect_beats(std::deque<Expected>& queue, Job& j, bool closed, int status, bool by_term) {
  std::deque<Expected> packet = pack_packet(j.llrs, status, by_term);
  size_t upto = closed ? packet.size() : j.llrs.size() * 6 / kBeatW;
  for (size_t b = j.pushed; b < upto; ++b) {
    if (!closed) {
      packet[b].last = false;
      packet[b].user = 0;
    }
    queue.push_back(packet[b]);
  }
  j.pushed = upto;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_io ANT %d LAY %d TEN %d seed %u\n", kAnt, kLay, kTen, seed);
  std::mt19937_64 rng(seed);
  auto coin = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };

  auto dut = std::make_unique<Vmtr_io>(context.get());
  uint64_t cycle = 0, errors = 0;
  auto fail = [&](const char* what, long got, long expected) {
    if (errors++ < 20) {
      std::printf("FAIL cycle %" PRIu64 " %s: got %ld expected %ld\n", cycle, what, got, expected);
    }
  };

  // IDLE INPUTS
  auto idle = [&]() {
    for (int w = 0; w < kAvecWords; ++w) dut->ul_ant_s_tdata[w] = 0;
    dut->ul_ant_s_tvalid = 0;
    dut->ul_ant_s_tlast = 0;
    dut->ul_ant_s_tid = 0;
    dut->ul_ant_s_tuser = 0;
    dut->lay_s_tvalid = 0;
    dut->dl_ant_m_tready = 0xF;
    dut->sch_io_rd_valid = 0;
    dut->sch_io_skip_valid = 0;
    dut->sch_io_open = 0;
    dut->sch_io_open_jid = 0;
    dut->dm_io_valid = 0;
    dut->sch_io_term_valid = 0;
    dut->csr_ten_rst_next = 0;
    dut->llr_credit = 0;
    dut->sch_io_lrx_act = 0;
    dut->sch_io_lrx_next_act = 0;
    dut->sch_io_lrd_valid = 0;
    dut->sch_io_lskip_valid = 0;
    dut->dlo_io_valid = 0;
    dut->sch_io_dopen = 0;
    dut->sch_io_dterm_valid = 0;
  };

  auto tick = [&]() {
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    ++cycle;
  };

  // RESET AND PARTITIONS
  idle();
  dut->rst_n = 0;
  dut->llr_m_tready = 0;
  dut->csr_ten_en = 0;
  dut->csr_ten_in_rst_next = 0;
  dut->sch_csr_live = 0;
  dut->sch_io_rx_act = 0;
  dut->sch_io_rx_next_act = 0;
  uint64_t egr_base = 0, egr_size = 0, aing_base = 0, aing_size = 0, ling = 0;
  const int egr_part = 4096 / kTen;
  const int aing_part = 2048 / kTen;
  for (int t = 0; t < kTen; ++t) {
    egr_base |= uint64_t(t * egr_part) << (kEgrCw * t);
    egr_size |= uint64_t(egr_part) << (kEgrCw * t);
    aing_base |= uint64_t(t * aing_part) << (kAingCw * t);
    aing_size |= uint64_t(t == 0 ? 8 : aing_part) << (kAingCw * t);
    ling |= uint64_t(t * 64) << (kLingCw * t);
  }
  dut->csr_host_egr_base = egr_base;
  dut->csr_host_egr_size = egr_size;
  dut->csr_host_aing_base = aing_base;
  dut->csr_host_aing_size = aing_size;
  dut->csr_host_ling_base = ling;
  dut->csr_host_ling_size = ling;
  dut->csr_host_rate = uint32_t(kRateA) | (uint32_t(kRateB) << 8);  // tenants 2 and 3 at RATE 0
  for (int i = 0; i < 4; ++i) tick();
  if (dut->llr_m_tvalid != 0) fail("valid during reset", 1, 0);
  dut->rst_n = 1;
  dut->csr_ten_en = (1u << kTen) - 1;
  tick();

  // SCOREBOARD
  std::vector<std::deque<Expected>> expect(kTen);
  std::vector<std::deque<Job>> jobs(kTen);
  std::vector<int> outstanding(kTen, 0), next_jid(kTen, 0), jobs_done(kTen, 0);
  std::vector<long> credit(kTen, 0);
  std::vector<bool> mid(kTen, false);
  bool held = false;
  Beat held_data(kBeatWords);
  int held_dest = 0, held_last = 0, held_user = 0;
  uint64_t beats_out = 0, double_cycles = 0;
  int wide_run = 0;
  std::vector<double> credit_prob;      // per tenant, overrides credit_p when set
  std::vector<int> transfers;           // llr_m_tdest of every beat, while logging
  bool log_transfers = false;
  uint64_t ready_cycles = 0;            // cycles with TREADY high, while logging

  // EGRESS BUSY AGAINST THE SCOREBOARD
  // A tenant with no open job and no expected beat left has nothing in the egress, so its registered
  // busy bit must be low after the edge. One that had something in the cycle before and still has
  // something other than an open of this cycle must show it.
  std::vector<bool> pending_before(kTen, false);
  uint64_t busy_checked_at = ~uint64_t(0);
  auto check_busy = [&](const std::vector<bool>& pending_now, const std::vector<bool>& held_now, uint64_t at) {
    const bool follows = busy_checked_at + 1 == at;
    for (int t = 0; t < kTen; ++t) {
      const bool busy = (dut->io_csr_egr_busy >> t) & 1;
      if (!pending_now[t] && busy) fail("egress busy with nothing left, tenant", t, -1);
      if (follows && pending_before[t] && held_now[t] && !busy) fail("egress not busy with beats left, tenant", t, -1);
    }
    pending_before = pending_now;
    busy_checked_at = at;
  };

  // One cycle of egress traffic. Returns after the clock edge.
  auto egress_cycle = [&](double ready_p, double credit_p, bool allow_new, int reset_ten) {
    idle();
    dut->llr_m_tready = coin(ready_p);
    uint32_t credits = 0;
    for (int t = 0; t < kTen; ++t) {
      if (coin(credit_prob.empty() ? credit_p : credit_prob[t])) credits |= 1u << t;
    }
    dut->llr_credit = credits;
    if (log_transfers && dut->llr_m_tready) ++ready_cycles;

    // open, vector or term, at most one of each per cycle
    int t0 = pick(0, kTen - 1);
    bool vector_sent = false;
    for (int k = 0; k < kTen && reset_ten < 0; ++k) {
      int t = (t0 + k) % kTen;
      if (allow_new && outstanding[t] < 2 && jobs[t].size() < 2 && coin(0.3)) {
        Job j;
        j.jid = next_jid[t];
        next_jid[t] = (next_jid[t] + 1) % 16;
        j.layers = coin(0.5) ? kLay : pick(1, kLay);
        j.mod = coin(0.5) ? 3 : pick(0, 3);
        j.nvec = pick(1, 40);
        if (coin(0.2)) j.term_at = pick(0, j.nvec - 1);
        j.opened = true;
        j.open_cycle = cycle;
        dut->sch_io_open |= 1u << t;
        dut->sch_io_open_jid |= uint32_t(j.jid) << (4 * t);
        jobs[t].push_back(j);
        ++outstanding[t];
        break;
      }
    }
    for (int k = 0; k < kTen && !vector_sent; ++k) {
      int t = (t0 + k) % kTen;
      if (jobs[t].empty() || t == reset_ten) continue;
      Job& j = jobs[t].front();
      if (cycle < j.open_cycle + 2) continue;
      uint64_t room = (dut->io_sch_egr_room >> (kEgrCw * t)) & ((1u << kEgrCw) - 1);
      if (j.sent == j.term_at) {
        dut->sch_io_term_valid = 1;
        dut->sch_io_term_tenant = t;
        dut->sch_io_term_jid = j.jid;
        dut->sch_io_term_status = kStDeadline;
        expect_beats(expect[t], j, true, kStDeadline, true);
        jobs[t].pop_front();
        break;
      }
      if (room < 8) continue;
      bool lastj = (j.sent == j.nvec - 1);
      int n = j.layers * 2 * (j.mod + 1);
      for (int w = 0; w < kLay * 8 * 6 / 32; ++w) dut->dm_io_llr[w] = uint32_t(rng());
      for (int i = 0; i < n; ++i) {
        int v = pick(0, 63);
        j.llrs.push_back(v);
        for (int b = 0; b < 6; ++b) {
          int bit = 6 * i + b;
          uint32_t& word = dut->dm_io_llr[bit / 32];
          word = (word & ~(1u << (bit % 32))) | (uint32_t((v >> b) & 1) << (bit % 32));
        }
      }
      dut->dm_io_valid = 1;
      dut->dm_io_meta = t | (j.jid << 2) | (j.mod << 6) | (j.layers << 8) | (lastj << 15);
      ++j.sent;
      vector_sent = true;
      if (n * 6 > kBeatW) ++wide_run;
      expect_beats(expect[t], j, lastj, kStOk, false);
      if (lastj) jobs[t].pop_front();
    }

    dut->eval();

    // llr_m checks before the edge
    if (held) {
      bool same = dut->llr_m_tvalid && dut->llr_m_tdest == held_dest && dut->llr_m_tlast == held_last &&
                  dut->llr_m_tuser == held_user;
      for (int w = 0; w < kBeatWords && same; ++w) same = dut->llr_m_tdata[w] == held_data[w];
      if (!same) fail("llr_m changed before TREADY", 0, 1);
    }
    if (dut->llr_m_tvalid) {
      int d = dut->llr_m_tdest;
      if (dut->llr_m_tready) {
        if (credit[d] < 1) fail("beat sent without credit", credit[d], 1);
        --credit[d];
        ++beats_out;
        if (log_transfers) transfers.push_back(d);
        if (expect[d].empty()) {
          fail("unexpected beat for tenant", d, -1);
        } else {
          const Expected& e = expect[d].front();
          bool ok = e.last == bool(dut->llr_m_tlast) && e.user == int(dut->llr_m_tuser);
          for (int w = 0; w < kBeatWords && ok; ++w) ok = e.data[w] == dut->llr_m_tdata[w];
          if (!ok) {
            fail("llr_m beat mismatch, tenant", d, d);
            std::printf("  word0 got %08x expected %08x last %d/%d user %d/%d\n", dut->llr_m_tdata[0],
                        e.data[0], dut->llr_m_tlast, e.last, dut->llr_m_tuser, e.user);
          }
          expect[d].pop_front();
        }
        mid[d] = !dut->llr_m_tlast;
        held = false;
      } else {
        held = true;
        held_dest = dut->llr_m_tdest;
        held_last = dut->llr_m_tlast;
        held_user = dut->llr_m_tuser;
        for (int w = 0; w < kBeatWords; ++w) held_data[w] = dut->llr_m_tdata[w];
      }
    }
    for (int t = 0; t < kTen; ++t) credit[t] += (credits >> t) & 1;

    if (dut->io_sch_closed_valid) {
      int t = dut->io_sch_closed_tenant;
      if (outstanding[t] <= 0) fail("close report without packet", t, -1);
      --outstanding[t];
      ++jobs_done[t];
    }
    const uint64_t at = cycle;
    std::vector<bool> pending(kTen), held_now(kTen);
    for (int t = 0; t < kTen; ++t) {
      pending[t] = !jobs[t].empty() || !expect[t].empty();
      held_now[t] = !expect[t].empty() || (!jobs[t].empty() && jobs[t].front().open_cycle < at);
    }
    tick();
    check_busy(pending, held_now, at);
  };

  // PHASE 1: RANDOM TRAFFIC WITH BACKPRESSURE
  for (int i = 0; i < 40000 && cycle < kWatchdog; ++i) {
    double ready = (i / 4000) % 2 ? 0.9 : 0.4;
    egress_cycle(ready, 0.6, true, -1);
  }
  for (int i = 0; i < 20000 && cycle < kWatchdog; ++i) {
    bool busy = false;
    for (int t = 0; t < kTen; ++t) busy = busy || !jobs[t].empty() || !expect[t].empty();
    if (!busy) break;
    egress_cycle(0.9, 0.8, false, -1);
  }
  for (int t = 0; t < kTen; ++t) {
    if (!expect[t].empty() || !jobs[t].empty()) fail("beats left after drain, tenant", t, -1);
    std::printf("tenant %d packets %d\n", t, jobs_done[t]);
  }
  std::printf("phase 1: %" PRIu64 " beats, %d vectors wider than a beat\n", beats_out, wide_run);

  // PHASE 2: TWO BEATS PER CYCLE, 16 LAYERS 256-QAM BACK TO BACK
  {
    for (int t = 0; t < kTen; ++t) credit[t] += 0;
    idle();
    dut->sch_io_open = 1;
    dut->sch_io_open_jid = 5;
    outstanding[0]++;
    tick();
    idle();
    tick();
    tick();
    std::vector<int> all;
    const int nvec = 40;
    for (int v = 0; v < nvec; ++v) {
      idle();
      dut->llr_m_tready = 0;
      int n = kLay * 8;
      for (int i = 0; i < n; ++i) {
        int x = pick(0, 63);
        all.push_back(x);
        for (int b = 0; b < 6; ++b) {
          int bit = 6 * i + b;
          uint32_t& word = dut->dm_io_llr[bit / 32];
          word = (word & ~(1u << (bit % 32))) | (uint32_t((x >> b) & 1) << (bit % 32));
        }
      }
      dut->dm_io_valid = 1;
      dut->dm_io_meta = 0 | (5 << 2) | (3 << 6) | (kLay << 8) | ((v == nvec - 1) << 15);
      tick();
      uint64_t room = dut->io_sch_egr_room & ((1u << kEgrCw) - 1);
      (void)room;
    }
    for (auto& e : pack_packet(all, kStOk, false)) expect[0].push_back(e);
    double_cycles = nvec;
    for (int i = 0; i < 400; ++i) egress_cycle(1.0, 1.0, false, -1);
    if (!expect[0].empty()) fail("phase 2 beats missing", expect[0].size(), 0);
    std::printf("phase 2: %d vectors of %d bits in %" PRIu64 " cycles\n", nvec, kLay * 48,
                double_cycles);
  }

  // PHASE 3: SOFT RESET IN MID-PACKET WITH A BEAT HELD UNDER TREADY LOW
  {
    const int t = 1;
    idle();
    dut->sch_io_open = 1u << t;
    dut->sch_io_open_jid = 9u << (4 * t);
    outstanding[t]++;
    tick();
    idle();
    tick();
    tick();
    for (int v = 0; v < 6; ++v) {
      idle();
      dut->llr_credit = 1u << t;
      credit[t]++;
      for (int w = 0; w < kLay * 8 * 6 / 32; ++w) dut->dm_io_llr[w] = uint32_t(rng());
      dut->dm_io_valid = 1;
      dut->dm_io_meta = t | (9 << 2) | (3 << 6) | (kLay << 8);
      tick();
    }
    // wait until a beat of the tenant is presented and hold it
    idle();
    dut->llr_m_tready = 0;
    for (int i = 0; i < 20 && !(dut->llr_m_tvalid && dut->llr_m_tdest == t); ++i) tick();
    if (!(dut->llr_m_tvalid && dut->llr_m_tdest == t)) fail("no beat presented before reset", 0, 1);
    Beat presented(kBeatWords);
    for (int w = 0; w < kBeatWords; ++w) presented[w] = dut->llr_m_tdata[w];
    bool presented_last = dut->llr_m_tlast;

    // The soft reset is driven a cycle ahead, so the beat is held one more cycle before it.
    dut->csr_ten_rst_next = 1u << t;
    dut->csr_ten_in_rst_next = 1u << t;
    tick();
    idle();
    dut->csr_ten_in_rst_next = 1u << t;
    tick();
    for (int i = 0; i < 5; ++i) {
      dut->llr_m_tready = 0;
      dut->csr_ten_in_rst_next = i < 4 ? 1u << t : 0;
      tick();
      if (!dut->llr_m_tvalid || dut->llr_m_tdest != t) fail("presented beat withdrawn in reset", 0, 1);
    }
    outstanding[t] = 0;
    expect[t].clear();
    expect[t].push_back({presented, presented_last, 0});
    if (!presented_last) expect[t].push_back({Beat(kBeatWords, 0), true, kStReset});
    held = false;
    for (int i = 0; i < 200; ++i) egress_cycle(0.5, 0.5, false, -1);
    if (!expect[t].empty()) fail("reset close beats missing", expect[t].size(), 0);
    // the tenant runs a new job after the reset
    for (int i = 0; i < 3000; ++i) egress_cycle(0.8, 0.7, i < 1500, -1);
    for (int i = 0; i < 3000; ++i) {
      bool busy = false;
      for (int k = 0; k < kTen; ++k) busy = busy || !jobs[k].empty() || !expect[k].empty();
      if (!busy) break;
      egress_cycle(1.0, 1.0, false, -1);
    }
    for (int k = 0; k < kTen; ++k) {
      if (!expect[k].empty() || !jobs[k].empty()) {
        fail("beats left after reset phase, tenant", k, -1);
        std::printf("  expected %zu jobs %zu outstanding %d room %d credit %ld\n", expect[k].size(),
                    jobs[k].size(), outstanding[k],
                    int((dut->io_sch_egr_room >> (kEgrCw * k)) & ((1u << kEgrCw) - 1)), credit[k]);
        if (!jobs[k].empty()) {
          std::printf("  job sent %d of %d term_at %d\n", jobs[k].front().sent, jobs[k].front().nvec,
                      jobs[k].front().term_at);
        }
      }
    }
  }

  // PHASE 3B: SOFT RESET WITH A CLOSED PACKET WAITING
  // Job A is closed, by its last vector or by a term, and waits under TREADY low with its first
  // beat presented. Job B is open behind it with beats in the partition. The reset keeps A whole
  // with its status and drops B without a RESET beat, because the presented beat is A's.
  for (int variant = 0; variant < 3; ++variant) {
    const int t = 2;
    const int a_jid = 3, b_jid = 4;
    const int a_vecs = variant == 1 ? 1 : 6;
    const bool a_term = variant == 2;
    held = false;
    for (int k = 0; k < kTen; ++k) {
      if (!expect[k].empty() || !jobs[k].empty()) fail("beats left before the kept-packet case", k, -1);
      outstanding[k] = 0;
    }
    int reports = 0, report_status = -1;
    auto step = [&]() {
      dut->eval();
      if (dut->io_sch_closed_valid && dut->io_sch_closed_tenant == t) {
        if (dut->io_sch_closed_jid != a_jid) fail("close report of the open job", dut->io_sch_closed_jid, a_jid);
        ++reports;
        report_status = dut->io_sch_closed_status;
      }
      tick();
    };
    auto send_vector = [&](std::vector<int>& llrs, int jid, bool lastj) {
      idle();
      dut->llr_m_tready = 0;
      int n = kLay * 8;
      for (int i = 0; i < n; ++i) {
        int x = pick(0, 63);
        llrs.push_back(x);
        for (int b = 0; b < 6; ++b) {
          int bit = 6 * i + b;
          uint32_t& word = dut->dm_io_llr[bit / 32];
          word = (word & ~(1u << (bit % 32))) | (uint32_t((x >> b) & 1) << (bit % 32));
        }
      }
      dut->dm_io_valid = 1;
      dut->dm_io_meta = t | (jid << 2) | (3 << 6) | (kLay << 8) | (int(lastj) << 15);
      step();
    };

    // open both jobs
    idle();
    dut->llr_m_tready = 0;
    dut->sch_io_open = 1u << t;
    dut->sch_io_open_jid = uint32_t(a_jid) << (4 * t);
    step();
    idle();
    dut->llr_m_tready = 0;
    dut->sch_io_open = 1u << t;
    dut->sch_io_open_jid = uint32_t(b_jid) << (4 * t);
    step();
    idle();
    dut->llr_m_tready = 0;
    step();

    // A closes, B gets three vectors
    std::vector<int> a_llrs, b_llrs;
    for (int v = 0; v < a_vecs; ++v) send_vector(a_llrs, a_jid, !a_term && v == a_vecs - 1);
    if (a_term) {
      idle();
      dut->llr_m_tready = 0;
      dut->sch_io_term_valid = 1;
      dut->sch_io_term_tenant = t;
      dut->sch_io_term_jid = a_jid;
      dut->sch_io_term_status = kStDeadline;
      step();
    }
    for (int v = 0; v < 3; ++v) send_vector(b_llrs, b_jid, false);

    // credits for every beat the egress can read ahead, then wait for A's report
    for (int i = 0; i < 30; ++i) {
      idle();
      dut->llr_m_tready = 0;
      dut->llr_credit = 1u << t;
      credit[t]++;
      if (i == 29) {
        dut->csr_ten_rst_next = 1u << t;
        dut->csr_ten_in_rst_next = 1u << t;
      }
      step();
    }
    const int a_status = a_term ? kStDeadline : kStOk;
    if (reports != 1 || report_status != a_status) fail("close report of A", report_status, a_status);
    if (!(dut->llr_m_tvalid && dut->llr_m_tdest == t)) fail("A not presented before reset", 0, 1);

    // soft reset from the cycle after the last credit, TREADY stays low for part of it
    idle();
    dut->llr_m_tready = 0;
    dut->csr_ten_in_rst_next = 1u << t;
    step();
    for (int i = 0; i < 15; ++i) {
      idle();
      dut->llr_m_tready = 0;
      dut->csr_ten_in_rst_next = i < 14 ? 1u << t : 0;
      step();
      if (!dut->llr_m_tvalid || dut->llr_m_tdest != t) fail("presented beat withdrawn in reset", 0, 1);
    }
    idle();
    expect[t].clear();
    for (auto& e : pack_packet(a_llrs, a_status, a_term)) expect[t].push_back(e);
    const size_t a_beats = expect[t].size();
    for (int i = 0; i < 400; ++i) egress_cycle(0.5, 0.5, false, -1);
    if (!expect[t].empty()) fail("closed packet not delivered whole, beats missing", expect[t].size(), 0);
    int room = int((dut->io_sch_egr_room >> (kEgrCw * t)) & ((1u << kEgrCw) - 1));
    if (room != egr_part) fail("egress room after the kept packet left", room, egr_part);
    std::printf("phase 3b variant %d: closed packet of %zu beats kept across the reset\n", variant,
                a_beats);

    // the tenant runs new jobs behind the kept packet
    for (int i = 0; i < 2000; ++i) egress_cycle(0.8, 0.7, i < 1000, -1);
    for (int i = 0; i < 3000; ++i) {
      bool busy = false;
      for (int k = 0; k < kTen; ++k) busy = busy || !jobs[k].empty() || !expect[k].empty();
      if (!busy) break;
      egress_cycle(1.0, 1.0, false, -1);
    }
    for (int k = 0; k < kTen; ++k) {
      if (!expect[k].empty() || !jobs[k].empty()) fail("beats left after the kept-packet case", k, -1);
    }
  }

  // PHASE 4: EGRESS SHARE, ONE TENANT SLOW ON CREDITS
  // Tenants 0 and 1 fill their partitions with TREADY low, then drain together. A model of the share
  // rule predicts every beat's tenant while both compete. Tenant 0 then runs out of credits and gets
  // them back slowly, and tenant 1 must take every cycle the port offers. In the second run tenant 0
  // is disabled once its packet has closed, and its waiting beats still compete at its weight.
  for (int variant = 0; variant < 2; ++variant) {
    const int a = 0, b = 1, nvec = 400;
    const uint32_t all = (1u << kTen) - 1;
    const int beats_each = nvec * 3 / 2;  // 16 layers at 256-QAM, 1.5 beats per vector
    const int credits_a = 400;
    const int in_flight = 5;              // four-beat queue and the output register

    // a full reset clears credits and share counters
    idle();
    dut->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    dut->rst_n = 1;
    tick();
    for (int t = 0; t < kTen; ++t) {
      if (!expect[t].empty() || !jobs[t].empty()) fail("beats left before the share case", t, -1);
      credit[t] = 0;
      outstanding[t] = 0;
      mid[t] = false;
    }
    held = false;

    // the model of the share rule
    struct ShareModel {
      int weight[4] = {1, 1, 1, 1};
      int share[4] = {0, 0, 0, 0};
      int last = 0;
      int choose(uint32_t competing) {
        uint32_t owed = 0;
        for (int t = 0; t < kTen; ++t) owed |= uint32_t(share[t] > 0) << t;
        const bool round_end = competing != 0 && (competing & owed) == 0;
        if (round_end) {
          for (int t = 0; t < kTen; ++t) share[t] = weight[t];
        }
        const uint32_t cand = round_end ? competing : (competing & owed);
        for (int k = 1; k <= kTen; ++k) {
          int t = (last + k) % kTen;
          if ((cand >> t) & 1) {
            --share[t];
            last = t;
            return t;
          }
        }
        return -1;
      }
    } model;
    const int rates[4] = {kRateA, kRateB, 0, 0};
    int weight_sum = 0;
    for (int t = 0; t < kTen; ++t) {
      model.weight[t] = std::max(1, rates[t]);
      weight_sum += model.weight[t];
    }

    auto open_job = [&](int t, int jid) {
      idle();
      dut->sch_io_open = 1u << t;
      dut->sch_io_open_jid = uint32_t(jid) << (4 * t);
      Job j;
      j.jid = jid;
      j.layers = kLay;
      j.mod = 3;
      j.nvec = nvec;
      j.opened = true;
      j.open_cycle = cycle;
      jobs[t].push_back(j);
      ++outstanding[t];
      tick();
    };

    // fill with TREADY low, tenant 0 first, credits for tenant 0 capped
    log_transfers = true;
    transfers.clear();
    ready_cycles = 0;
    credit_prob.assign(kTen, 0.0);
    open_job(a, 3);
    int granted_a = 0;
    for (int i = 0; i < 4000 && !jobs[a].empty(); ++i) {
      credit_prob[a] = granted_a < credits_a ? 1.0 : 0.0;
      egress_cycle(0.0, 0.0, false, -1);
      granted_a += granted_a < credits_a;
    }
    open_job(b, 4);
    credit_prob[b] = 1.0;
    for (int i = 0; i < 4000 && !jobs[b].empty(); ++i) {
      credit_prob[a] = granted_a < credits_a ? 1.0 : 0.0;
      egress_cycle(0.0, 0.0, false, -1);
      granted_a += granted_a < credits_a;
    }
    if (!transfers.empty()) fail("beats sent with TREADY low", transfers.size(), 0);
    if (variant == 1) dut->csr_ten_en = all & ~(1u << a);

    // both drain at full rate while tenant 0 has credits left
    credit_prob[a] = 0.0;
    const uint64_t drain_start = transfers.size();
    for (int i = 0; i < 3000; ++i) {
      int sent_a = 0;
      for (int d : transfers) sent_a += d == a;
      if (granted_a - sent_a < 8) break;
      egress_cycle(1.0, 0.0, false, -1);
    }
    (void)drain_start;

    // compare with the model while both tenants compete at their pick
    int compared = 0, count[2] = {0, 0}, left[2] = {beats_each, beats_each};
    int credit_left_a = credits_a;
    for (size_t k = 0; k < transfers.size(); ++k) {
      const bool both = left[a] >= 16 && left[b] >= 16 && credit_left_a >= 8;
      if (k >= size_t(in_flight) && !both) break;
      const int want = model.choose(k < size_t(in_flight) ? (1u << a) : ((1u << a) | (1u << b)));
      if (transfers[k] != want) {
        fail("beat tenant against the share model, beat", long(k), want);
        break;
      }
      if (k >= size_t(in_flight)) {
        ++compared;
        ++count[transfers[k]];
      }
      --left[transfers[k]];
      credit_left_a -= transfers[k] == a;
    }
    if (compared < 300) fail("beats compared with the share model", compared, 300);

    // the stated share over the compared run, each tenant against all counted weights
    for (int t : {a, b}) {
      const double bound = double(model.weight[t]) * (compared - 2 * (weight_sum - model.weight[t])) /
          weight_sum - in_flight;
      if (count[t] < bound) fail("beats below the stated share, tenant", count[t], long(bound));
    }
    std::printf("share%s: %d beats compared, tenant 0 %d (weight %d), tenant 1 %d (weight %d)\n",
                variant ? ", tenant 0 disabled" : "", compared, count[a], model.weight[a], count[b], model.weight[b]);

    // tenant 0 slow on credits, tenant 1 takes every cycle that TREADY offers
    const size_t slow_start = transfers.size();
    ready_cycles = 0;
    credit_prob[a] = 0.05;
    int sent_b_slow = 0, slow_cycles = 0;
    for (int i = 0; i < 4000; ++i) {
      int sent_b = 0;
      for (int d : transfers) sent_b += d == b;
      if (beats_each - sent_b < 16) break;
      egress_cycle(0.9, 0.0, false, -1);
      ++slow_cycles;
    }
    for (size_t k = slow_start; k < transfers.size(); ++k) sent_b_slow += transfers[k] == b;
    const long sent_slow = long(transfers.size() - slow_start);
    if (sent_slow + 2 < long(ready_cycles)) fail("port idle while tenant 1 competes", sent_slow, ready_cycles);
    const double bound_b = double(model.weight[b]) * (sent_slow - 2 * (weight_sum - model.weight[b])) /
        weight_sum - in_flight;
    if (sent_b_slow < bound_b) fail("tenant 1 below its share beside a slow tenant", sent_b_slow, long(bound_b));
    std::printf("share: slow tenant 0 %ld beats, tenant 1 %d of %" PRIu64 " ready cycles in %d cycles\n",
                sent_slow - sent_b_slow, sent_b_slow, ready_cycles, slow_cycles);

    // drain everything
    log_transfers = false;
    credit_prob.clear();
    for (int i = 0; i < 6000; ++i) {
      bool busy = false;
      for (int t = 0; t < kTen; ++t) busy = busy || !jobs[t].empty() || !expect[t].empty();
      if (!busy) break;
      egress_cycle(1.0, 1.0, false, -1);
    }
    for (int t = 0; t < kTen; ++t) {
      if (!expect[t].empty() || !jobs[t].empty()) fail("beats left after the share case, tenant", t, -1);
    }
    dut->csr_ten_en = all;
  }

  auto send_vector = [&](int t, int slot, int sym, bool sos, bool last, uint32_t tag, uint32_t lanes) {
    idle();
    for (int w = 0; w < kAvecWords; ++w) dut->ul_ant_s_tdata[w] = tag * 1000 + w;
    dut->ul_ant_s_tvalid = lanes;
    dut->ul_ant_s_tlast = last ? 0xF : 0;
    uint64_t user = (uint64_t(slot) << 5) | (uint64_t(sos) << 4) | sym;
    uint64_t tid = 0, users = 0;
    for (int l = 0; l < 4; ++l) {
      tid |= uint64_t(t) << (2 * l);
      users |= user << (13 * l);
    }
    dut->ul_ant_s_tid = tid;
    dut->ul_ant_s_tuser = users;
  };

  // PHASE 5: INGRESS MATCHING, OVERFLOW, LOCKSTEP AND POP LATENCY
  {
    int done_status = -1, drops = 0, lockstep = 0;
    auto step = [&]() {
      tick();
      if (dut->io_sch_rx_done & 1) done_status = dut->io_sch_rx_status & 0xF;
      if (dut->io_csr_cnt_drop & 1) ++drops;
      lockstep += dut->io_csr_host_lockstep;
    };
    // tenant 0 ring holds 8, a 12-vector job overflows at vector 8
    dut->sch_io_rx_act = 1;
    dut->sch_io_rx_slot = 3;
    dut->sch_io_rx_sym = 2;
    dut->sch_io_rx_nvec = 12;
    dut->sch_io_rx_jid = 1;
    for (int v = 0; v < 12; ++v) {
      send_vector(0, 3, 2, v == 0, v == 11, v, 0xF);
      step();
    }
    idle();
    step();
    step();
    if (done_status != kStOverflow) fail("overflow status", done_status, kStOverflow);
    if (drops != 0) fail("discarded beats counted", drops, 0);
    uint64_t avail = dut->io_sch_avail & 0xFFF;
    if (avail != 8) fail("ring occupancy after overflow", avail, 8);
    // pops return the vectors in order, two cycles later
    for (int v = 0; v < 8; ++v) {
      idle();
      dut->sch_io_rd_valid = 1;
      dut->sch_io_rd_tenant = 0;
      step();
      idle();
      step();
      if (dut->io_ap_vec[5] != uint32_t(v * 1000 + 5)) fail("popped vector", dut->io_ap_vec[5], v * 1000 + 5);
    }
    // Every vector is popped in the first cycle in which io_sch_avail shows it, which is the
    // cycle after its write.
    dut->sch_io_rx_jid = 4;
    dut->sch_io_rx_sym = 3;
    dut->sch_io_rx_nvec = 4;
    int sent = 0, popped = 0, checked = 0;
    bool popped_last = false;
    for (int c = 0; c < 12; ++c) {
      if (sent < 4) {
        send_vector(0, 3, 3, sent == 0, sent == 3, 40 + sent, 0xF);
        ++sent;
      } else {
        idle();
      }
      bool pop_now = (dut->io_sch_avail & 0xFFF) != 0;
      dut->sch_io_rd_valid = pop_now;
      dut->sch_io_rd_tenant = 0;
      step();
      if (popped_last) {
        uint32_t want = uint32_t((40 + checked) * 1000 + 5);
        if (dut->io_ap_vec[5] != want) fail("vector popped after its write", dut->io_ap_vec[5], want);
        ++checked;
      }
      popped_last = pop_now;
      if (pop_now) ++popped;
    }
    if (popped != 4 || checked != 4) fail("vectors popped after their write", checked, 4);
    if (done_status != kStOk) fail("receive status before the pops", done_status, kStOk);
    dut->sch_io_rx_sym = 2;

    // new job: a misaligned cycle, a beat without sos, then a clean 3-vector receive
    done_status = -1;
    dut->sch_io_rx_jid = 2;
    dut->sch_io_rx_nvec = 3;
    send_vector(0, 3, 2, true, false, 50, 0x7);
    step();
    send_vector(0, 3, 2, false, false, 51, 0xF);
    step();
    for (int v = 0; v < 3; ++v) {
      send_vector(0, 3, 2, v == 0, v == 2, 60 + v, 0xF);
      step();
    }
    idle();
    step();
    step();
    if (lockstep != 1) fail("lockstep pulses", lockstep, 1);
    if (drops != 1) fail("counted drops", drops, 1);
    if (done_status != kStOk) fail("receive status", done_status, kStOk);
    avail = dut->io_sch_avail & 0xFFF;
    if (avail != 3) fail("ring occupancy", avail, 3);
    // early TLAST ends the receive with LENGTH
    done_status = -1;
    dut->sch_io_rx_jid = 3;
    dut->sch_io_rx_nvec = 5;
    for (int v = 0; v < 2; ++v) {
      send_vector(0, 3, 2, v == 0, v == 1, 70 + v, 0xF);
      step();
    }
    idle();
    step();
    step();
    if (done_status != kStLength) fail("length status", done_status, kStLength);
    dut->sch_io_rx_act = 0;
    idle();
    step();

    // Two symbols of tenant 1 back to back without an idle cycle. The scheduler model shows the
    // next job until the cycle after the report of the first receive, then makes it the current one.
    const int t = 1;
    const int nvec_a = 6, nvec_b = 5;
    auto show = [&](bool act, int slot, int sym, int nvec, int jid, bool next) {
      if (next) {
        dut->sch_io_rx_next_act = act ? 1u << t : 0;
        dut->sch_io_rx_next_slot = uint32_t(slot) << (8 * t);
        dut->sch_io_rx_next_sym = uint32_t(sym) << (4 * t);
        dut->sch_io_rx_next_nvec = uint64_t(nvec) << (12 * t);
        dut->sch_io_rx_next_jid = uint32_t(jid) << (4 * t);
      } else {
        dut->sch_io_rx_act = act ? 1u << t : 0;
        dut->sch_io_rx_slot = uint32_t(slot) << (8 * t);
        dut->sch_io_rx_sym = uint32_t(sym) << (4 * t);
        dut->sch_io_rx_nvec = uint64_t(nvec) << (12 * t);
        dut->sch_io_rx_jid = uint32_t(jid) << (4 * t);
      }
    };
    show(true, 7, 3, nvec_a, 4, false);
    show(true, 7, 4, nvec_b, 5, true);
    idle();
    step();
    const uint64_t avail_before = (dut->io_sch_avail >> (kAingCw * t)) & 0xFFF;
    std::vector<int> statuses;
    int tenant_drops = 0;
    bool promote = false;
    for (int v = 0; v < nvec_a + nvec_b + 4; ++v) {
      if (v < nvec_a) {
        send_vector(t, 7, 3, v == 0, v == nvec_a - 1, 200 + v, 0xF);
      } else if (v < nvec_a + nvec_b) {
        int k = v - nvec_a;
        send_vector(t, 7, 4, k == 0, k == nvec_b - 1, 200 + v, 0xF);
      } else {
        idle();
      }
      bool promote_now = promote;
      tick();
      if (promote_now) {
        show(true, 7, 4, nvec_b, 5, false);
        show(false, 0, 0, 0, 0, true);
        promote = false;
      }
      if ((dut->io_sch_rx_done >> t) & 1) {
        statuses.push_back((dut->io_sch_rx_status >> (4 * t)) & 0xF);
        promote = statuses.size() == 1;
        if (statuses.size() == 2) show(false, 0, 0, 0, 0, false);
      }
      if ((dut->io_csr_cnt_drop >> t) & 1) ++tenant_drops;
    }
    if (statuses.size() != 2) fail("back-to-back receive reports", statuses.size(), 2);
    for (size_t i = 0; i < statuses.size(); ++i) {
      if (statuses[i] != kStOk) fail("back-to-back receive status", statuses[i], kStOk);
    }
    if (tenant_drops != 0) fail("back-to-back counted drops", tenant_drops, 0);
    uint64_t avail_after = (dut->io_sch_avail >> (kAingCw * t)) & 0xFFF;
    if (avail_after != avail_before + nvec_a + nvec_b) {
      fail("back-to-back ring occupancy", avail_after, avail_before + nvec_a + nvec_b);
    }
    for (uint64_t v = 0; v < avail_before; ++v) {
      idle();
      dut->sch_io_rd_valid = 1;
      dut->sch_io_rd_tenant = t;
      tick();
    }
    for (int v = 0; v < nvec_a + nvec_b; ++v) {
      idle();
      dut->sch_io_rd_valid = 1;
      dut->sch_io_rd_tenant = t;
      tick();
      idle();
      tick();
      uint32_t want = uint32_t((200 + v) * 1000 + 5);
      if (dut->io_ap_vec[5] != want) fail("back-to-back popped vector", dut->io_ap_vec[5], want);
    }
    std::printf("back to back: %d + %d vectors, reports %zu\n", nvec_a, nvec_b, statuses.size());
  }

  // PHASE 6: DISABLE WITH AN ADMITTED JOB
  // Tenant 2 is disabled while live, with vectors in its ring and a packet open. The ring and the
  // packet stay, a new beat is dropped and counted, and the packet leaves whole. Once the tenant is
  // no longer live its ring is emptied, and its waiting beats still leave when TREADY returns.
  {
    const int t = 2, kept = 6, popped = 4, nvec = 10;
    const uint32_t all = (1u << kTen) - 1;
    auto ring = [&]() { return int((dut->io_sch_avail >> (kAingCw * t)) & 0xFFF); };
    auto room = [&]() { return int((dut->io_sch_egr_room >> (kEgrCw * t)) & ((1u << kEgrCw) - 1)); };
    auto quiet_tick = [&]() {
      dut->llr_m_tready = 0;
      tick();
    };
    auto open_packet = [&](int jid) {
      idle();
      dut->sch_io_open = 1u << t;
      dut->sch_io_open_jid = uint32_t(jid) << (4 * t);
      Job j;
      j.jid = jid;
      j.layers = kLay;
      j.mod = 3;
      j.nvec = nvec;
      j.opened = true;
      j.open_cycle = cycle;
      jobs[t].push_back(j);
      ++outstanding[t];
      quiet_tick();
    };
    credit_prob.assign(kTen, 1.0);
    dut->sch_csr_live = 1u << t;
    dut->sch_io_rx_act = 1u << t;
    dut->sch_io_rx_slot = 9u << (8 * t);
    dut->sch_io_rx_sym = 5u << (4 * t);
    dut->sch_io_rx_nvec = uint64_t(kept) << (12 * t);
    dut->sch_io_rx_jid = 7u << (4 * t);
    dut->sch_io_rx_next_act = 0;
    int status = -1;
    for (int v = 0; v < kept + 2; ++v) {
      if (v < kept) {
        send_vector(t, 9, 5, v == 0, v == kept - 1, 300 + v, 0xF);
      } else {
        idle();
      }
      quiet_tick();
      if ((dut->io_sch_rx_done >> t) & 1) status = (dut->io_sch_rx_status >> (4 * t)) & 0xF;
    }
    if (status != kStOk) fail("disable case, receive status", status, kStOk);
    if (ring() != kept) fail("disable case, ring before the disable", ring(), kept);

    open_packet(7);
    const int done_before = jobs_done[t];
    for (int i = 0; i < 100 && jobs[t].front().sent < nvec / 2; ++i) egress_cycle(0.0, 1.0, false, -1);

    // disabled while live: the beat of a job shown after the disable is dropped
    dut->csr_ten_en = all & ~(1u << t);
    egress_cycle(0.0, 1.0, false, -1);
    dut->sch_io_rx_sym = 6u << (4 * t);
    dut->sch_io_rx_nvec = uint64_t(1) << (12 * t);
    dut->sch_io_rx_jid = 9u << (4 * t);
    int drops = 0;
    send_vector(t, 9, 6, true, true, 399, 0xF);
    quiet_tick();
    for (int i = 0; i < 3; ++i) {
      drops += (dut->io_csr_cnt_drop >> t) & 1;
      idle();
      quiet_tick();
    }
    if (drops != 1) fail("disable case, counted drops of the disabled tenant", drops, 1);
    if (ring() != kept) fail("disable case, ring of the live disabled tenant", ring(), kept);
    for (int v = 0; v < popped; ++v) {
      idle();
      dut->sch_io_rd_valid = 1;
      dut->sch_io_rd_tenant = t;
      quiet_tick();
      idle();
      quiet_tick();
      const uint32_t want = uint32_t((300 + v) * 1000 + 5);
      if (dut->io_ap_vec[5] != want) fail("disable case, popped vector", dut->io_ap_vec[5], want);
    }
    for (int i = 0; i < 200 && !jobs[t].empty(); ++i) egress_cycle(0.0, 1.0, false, -1);
    for (int i = 0; i < 10; ++i) egress_cycle(0.0, 1.0, false, -1);
    if (!jobs[t].empty()) fail("disable case, vectors not taken", jobs[t].front().sent, nvec);
    if (jobs_done[t] != done_before + 1) fail("disable case, close reports", jobs_done[t] - done_before, 1);
    const size_t waiting = expect[t].size();
    if (waiting < size_t(nvec)) fail("disable case, beats waiting for TREADY", long(waiting), nvec);

    // no longer live: the ring is emptied and the waiting beats still leave
    dut->sch_csr_live = 0;
    egress_cycle(0.0, 1.0, false, -1);
    egress_cycle(0.0, 1.0, false, -1);
    if (ring() != 0) fail("disable case, ring once the tenant is idle", ring(), 0);
    for (int i = 0; i < 400 && !expect[t].empty(); ++i) egress_cycle(0.9, 1.0, false, -1);
    for (int i = 0; i < 10; ++i) egress_cycle(1.0, 1.0, false, -1);
    if (!expect[t].empty()) fail("disable case, beats left after the drain", long(expect[t].size()), 0);
    if (room() != egr_part) fail("disable case, room once drained", room(), egr_part);

    // enabled again, the next packet starts from the partition base
    dut->csr_ten_en = all;
    open_packet(8);
    for (int i = 0; i < 400 && (!jobs[t].empty() || !expect[t].empty()); ++i) egress_cycle(0.9, 1.0, false, -1);
    if (!jobs[t].empty() || !expect[t].empty()) fail("disable case, packet after the enable", long(expect[t].size()), 0);
    credit_prob.clear();
    dut->sch_io_rx_act = 0;
    std::printf("disable: %zu beats waiting when the tenant went idle\n", waiting);
  }

  // PHASE 7: EGRESS BUSY
  // Tenant 3 holds a closed packet under TREADY low and no credits, is disabled and soft reset, and
  // stays busy until the packet's last beat has transferred. Then a packet cut on llr_m by a soft
  // reset keeps it busy, with an empty partition, until its RESET beat has transferred.
  {
    const int t = 3;
    const uint32_t all = (1u << kTen) - 1;
    auto busy = [&]() { return bool((dut->io_csr_egr_busy >> t) & 1); };
    auto room = [&]() { return int((dut->io_sch_egr_room >> (kEgrCw * t)) & ((1u << kEgrCw) - 1)); };
    auto quiet = [&]() {
      idle();
      dut->llr_m_tready = 0;
    };
    auto vector = [&](std::vector<int>& llrs, int jid, bool lastj) {
      quiet();
      const int n = kLay * 8;
      for (int i = 0; i < n; ++i) {
        const int x = pick(0, 63);
        llrs.push_back(x);
        for (int b = 0; b < 6; ++b) {
          const int bit = 6 * i + b;
          uint32_t& word = dut->dm_io_llr[bit / 32];
          word = (word & ~(1u << (bit % 32))) | (uint32_t((x >> b) & 1) << (bit % 32));
        }
      }
      dut->dm_io_valid = 1;
      dut->dm_io_meta = t | (jid << 2) | (3 << 6) | (kLay << 8) | (int(lastj) << 15);
    };
    // Drives TREADY high with one credit per listed beat and checks each transferred beat of the
    // tenant against the list. The bit must stay high up to the last beat's handshake.
    auto drain = [&](std::deque<Expected>& want, int limit) {
      const int credits = int(want.size());
      for (int i = 0; i < limit && !want.empty(); ++i) {
        quiet();
        dut->llr_m_tready = 1;
        dut->llr_credit = i < credits ? 1u << t : 0;
        dut->eval();
        const bool handshake = dut->llr_m_tvalid && dut->llr_m_tdest == t;
        if (!busy()) fail("egress busy low before the last beat, cycle of the drain", i, -1);
        if (handshake) {
          const Expected& e = want.front();
          bool ok = e.last == bool(dut->llr_m_tlast) && e.user == int(dut->llr_m_tuser);
          for (int w = 0; w < kBeatWords && ok; ++w) ok = e.data[w] == dut->llr_m_tdata[w];
          if (!ok) fail("busy case, beat mismatch", int(want.size()), -1);
          want.pop_front();
        }
        tick();
      }
      if (!want.empty()) fail("busy case, beats not delivered", long(want.size()), 0);
    };
    for (int k = 0; k < kTen; ++k) {
      if (!expect[k].empty() || !jobs[k].empty()) fail("beats left before the busy case", k, -1);
    }
    // a full reset clears the credits left from the phases before
    idle();
    dut->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    dut->rst_n = 1;
    held = false;
    dut->csr_ten_en = all;
    dut->sch_csr_live = 0;
    quiet();
    tick();
    if (busy()) fail("busy case, tenant busy before its open", 1, 0);

    // the open sets the bit in the second cycle, and the kept beats hold it
    quiet();
    dut->sch_io_open = 1u << t;
    dut->sch_io_open_jid = 1u << (4 * t);
    tick();
    if (busy()) fail("busy case, bit after the open cycle", 1, 0);
    quiet();
    tick();
    if (!busy()) fail("busy case, bit in the second cycle after the open", 0, 1);
    std::vector<int> llrs;
    vector(llrs, 1, false);
    tick();
    vector(llrs, 1, true);
    tick();
    int reports = 0;
    for (int i = 0; i < 10; ++i) {
      quiet();
      dut->eval();
      reports += dut->io_sch_closed_valid && dut->io_sch_closed_tenant == t;
      tick();
      if (!busy()) fail("busy case, bit while the packet closes", 0, 1);
    }
    if (reports != 1) fail("busy case, close report", reports, 1);
    std::deque<Expected> packet = pack_packet(llrs, kStOk, false);
    const int beats = int(packet.size());
    if (room() != egr_part - beats) fail("busy case, room with the closed packet", room(), egr_part - beats);

    // disabled and soft reset: the closed packet is kept and the bit holds
    dut->csr_ten_en = all & ~(1u << t);
    quiet();
    dut->csr_ten_rst_next = 1u << t;
    dut->csr_ten_in_rst_next = 1u << t;
    tick();
    quiet();
    dut->csr_ten_in_rst_next = 1u << t;
    tick();
    for (int i = 0; i < 40; ++i) {
      quiet();
      dut->csr_ten_in_rst_next = i < 14 ? 1u << t : 0;
      tick();
      if (!busy()) fail("busy case, bit across the soft reset, cycle", i, -1);
    }
    if (room() != egr_part - beats) fail("busy case, room after the reset", room(), egr_part - beats);

    // the bit falls in the cycle after the last beat's handshake
    drain(packet, 40);
    if (busy()) fail("busy case, bit in the cycle after the last beat", 1, 0);
    quiet();
    tick();
    if (busy()) fail("busy case, bit once empty", 1, 0);
    if (room() != egr_part) fail("busy case, room once empty", room(), egr_part);

    // a packet cut on llr_m by a soft reset owes a RESET beat, and the bit waits for it
    dut->csr_ten_en = all;
    quiet();
    dut->sch_io_open = 1u << t;
    dut->sch_io_open_jid = 2u << (4 * t);
    tick();
    quiet();
    tick();
    std::vector<int> cut;
    for (int v = 0; v < 3; ++v) {
      vector(cut, 2, false);
      tick();
    }
    std::deque<Expected> first = pack_packet(cut, kStOk, false);
    first.resize(1);
    first.front().last = false;
    first.front().user = 0;
    drain(first, 40);
    for (int i = 0; i < 5; ++i) {
      quiet();
      if (i == 4) {
        dut->csr_ten_rst_next = 1u << t;
        dut->csr_ten_in_rst_next = 1u << t;
      }
      tick();
      if (dut->llr_m_tvalid) fail("busy case, beat presented without credit", 1, 0);
    }
    dut->csr_ten_en = all & ~(1u << t);
    quiet();
    dut->csr_ten_in_rst_next = 1u << t;
    tick();
    for (int i = 0; i < 40; ++i) {
      quiet();
      dut->csr_ten_in_rst_next = i < 14 ? 1u << t : 0;
      tick();
      if (!busy()) fail("busy case, bit with a RESET beat owed, cycle", i, -1);
    }
    if (room() != egr_part) fail("busy case, room with only a RESET beat owed", room(), egr_part);
    std::deque<Expected> reset_beat;
    reset_beat.push_back({Beat(kBeatWords, 0), true, kStReset});
    drain(reset_beat, 40);
    if (busy()) fail("busy case, bit in the cycle after the RESET beat", 1, 0);
    dut->csr_ten_en = all;
    quiet();
    tick();
    std::printf("busy: kept packet of %d beats and a RESET beat\n", beats);
  }

  // PHASE 8: ONE RESET BEAT FOR SEVERAL SOFT RESETS
  // Tenant 1 has sent two beats of a packet on llr_m and has no credits left when a soft reset cuts
  // the packet, so it owes a RESET beat. Before any credit returns, a second soft reset comes after
  // the first has ended (variant 0), a second and a third (variant 1), or a second pulse while the
  // first still lasts (variant 2). In variant 3 a closed packet waits behind the owed beat at the
  // second reset and another is written after it. The credits then release exactly one RESET beat
  // ahead of those packets, and the busy bit falls in the cycle after the tenant's last beat.
  for (int variant = 0; variant < 4; ++variant) {
    const int t = 1;
    const uint32_t all = (1u << kTen) - 1;
    auto busy = [&]() { return bool((dut->io_csr_egr_busy >> t) & 1); };
    auto room = [&]() { return int((dut->io_sch_egr_room >> (kEgrCw * t)) & ((1u << kEgrCw) - 1)); };
    auto quiet = [&]() {
      idle();
      dut->llr_m_tready = 0;
      dut->csr_ten_in_rst_next = 0;
    };

    // Ticks, and when asked checks that the tenant is busy and has nothing on llr_m.
    auto step = [&](bool silent) {
      tick();
      if (!silent) return;
      if (!busy()) fail("one-reset case, busy low while the tenant holds a packet or a RESET beat", 0, 1);
      if (dut->llr_m_tvalid && dut->llr_m_tdest == t) {
        fail("one-reset case, beat presented without credit", 1, 0);
      }
    };
    // A quiet cycle first, in which the reset is driven a cycle ahead, then the 16 cycles of the
    // reset. The cycle after them is the first without it.
    auto soft_reset = [&](int second_pulse) {
      for (int i = -1; i < 16; ++i) {
        quiet();
        dut->csr_ten_rst_next = (i + 1 == 0 || i + 1 == second_pulse) ? 1u << t : 0;
        dut->csr_ten_in_rst_next = i < 15 ? 1u << t : 0;
        step(true);
      }
    };
    auto stay = [&](int cycles) {
      for (int i = 0; i < cycles; ++i) {
        quiet();
        step(true);
      }
    };

    // Opens a packet and writes nvec vectors of all layers at 256-QAM. A closed packet must be
    // reported once, an open one not at all.
    auto packet = [&](int jid, int nvec, bool close, bool silent) {
      std::vector<int> llrs;
      quiet();
      dut->sch_io_open = 1u << t;
      dut->sch_io_open_jid = uint32_t(jid) << (4 * t);
      step(silent);
      quiet();
      step(silent);
      int reports = 0;
      for (int v = 0; v < nvec + 10; ++v) {
        quiet();
        if (v < nvec) {
          const int n = kLay * 8;
          for (int i = 0; i < n; ++i) {
            const int x = pick(0, 63);
            llrs.push_back(x);
            for (int b = 0; b < 6; ++b) {
              const int bit = 6 * i + b;
              uint32_t& word = dut->dm_io_llr[bit / 32];
              word = (word & ~(1u << (bit % 32))) | (uint32_t((x >> b) & 1) << (bit % 32));
            }
          }
          dut->dm_io_valid = 1;
          dut->dm_io_meta = t | (jid << 2) | (3 << 6) | (kLay << 8) | (int(close && v == nvec - 1) << 15);
        }
        dut->eval();
        if (dut->io_sch_closed_valid && dut->io_sch_closed_tenant == t) {
          ++reports;
          if (int(dut->io_sch_closed_jid) != jid) {
            fail("one-reset case, jid of the close report", dut->io_sch_closed_jid, jid);
          }
          if (int(dut->io_sch_closed_status) != kStOk) {
            fail("one-reset case, close status", dut->io_sch_closed_status, kStOk);
          }
        }
        step(silent);
      }
      if (reports != int(close)) fail("one-reset case, close reports", reports, int(close));
      return llrs;
    };

    // Drives TREADY high for a number of cycles, with one credit in each of the first ones. Every
    // beat of the tenant must be the next in the list, and none may follow. With fall set, the bit
    // must be high until the last beat's handshake and low from the cycle after.
    auto deliver = [&](std::deque<Expected> want, int credits, int cycles, bool fall) {
      const size_t total = want.size();
      int last_at = -1;
      for (int i = 0; i < cycles; ++i) {
        quiet();
        dut->llr_m_tready = 1;
        dut->llr_credit = i < credits ? 1u << t : 0;
        dut->eval();
        if (fall && !want.empty() && !busy()) {
          fail("one-reset case, busy low before the last beat, beats left", long(want.size()), 0);
        }
        if (dut->llr_m_tvalid && dut->llr_m_tdest == t) {
          if (want.empty()) {
            fail("one-reset case, beat after the expected ones, user", dut->llr_m_tuser, -1);
          } else {
            const Expected& e = want.front();
            bool ok = e.last == bool(dut->llr_m_tlast) && e.user == int(dut->llr_m_tuser);
            for (int w = 0; w < kBeatWords && ok; ++w) ok = e.data[w] == dut->llr_m_tdata[w];
            if (!ok) {
              fail("one-reset case, beat mismatch, beat", long(total - want.size()), -1);
              std::printf("  word0 got %08x expected %08x last %d/%d user %d/%d\n", dut->llr_m_tdata[0],
                          e.data[0], dut->llr_m_tlast, e.last, dut->llr_m_tuser, e.user);
            }
            want.pop_front();
            if (want.empty()) last_at = i;
          }
        }
        tick();
        if (fall && last_at >= 0 && busy()) {
          fail("one-reset case, busy high after the last beat, cycles after", i - last_at, -1);
        }
      }
      if (!want.empty()) fail("one-reset case, beats missing", long(want.size()), 0);
    };

    // a full reset clears the credits of the phases before
    idle();
    dut->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    dut->rst_n = 1;
    held = false;
    dut->csr_ten_en = all;
    dut->sch_csr_live = 0;
    quiet();
    tick();
    if (busy()) fail("one-reset case, busy before the first open", 1, 0);

    // two beats of the cut packet leave, the rest waits without credits
    std::vector<int> cut = packet(5, 3, false, false);
    std::deque<Expected> begun = pack_packet(cut, kStOk, false);
    begun.resize(2);
    for (Expected& e : begun) {
      e.last = false;
      e.user = 0;
    }
    deliver(begun, 2, 30, false);
    stay(5);

    // soft resets before any credit, in variant 3 with an open in the first cycle after the first
    std::vector<int> kept, later;
    soft_reset(variant == 2 ? 6 : -1);
    if (variant == 3) {
      kept = packet(6, 2, true, true);
    } else {
      stay(8);
    }
    if (variant != 2) {
      soft_reset(-1);
      stay(8);
    }
    if (variant == 1) {
      soft_reset(-1);
      stay(8);
    }
    if (variant == 3) later = packet(7, 1, true, true);
    stay(20);

    std::deque<Expected> want;
    want.push_back({Beat(kBeatWords, 0), true, kStReset});
    if (variant == 3) {
      for (auto& e : pack_packet(kept, kStOk, false)) want.push_back(e);
      for (auto& e : pack_packet(later, kStOk, false)) want.push_back(e);
    }
    const int waiting = int(want.size()) - 1;
    if (room() != egr_part - waiting) {
      fail("one-reset case, room while the RESET beat is owed", room(), egr_part - waiting);
    }

    // two credits more than beats, so that a second RESET beat would have one
    deliver(want, int(want.size()) + 2, 60, true);

    // the next packet takes the two spare credits and leaves without a RESET beat
    std::vector<int> next = packet(8, 4, true, false);
    std::deque<Expected> next_beats = pack_packet(next, kStOk, false);
    deliver(next_beats, int(next_beats.size()) - 2, 60, true);
    if (room() != egr_part) fail("one-reset case, room once empty", room(), egr_part);
    std::printf("one reset beat: variant %d, %d packet beats behind it\n", variant, waiting);
  }

  std::printf("%" PRIu64 " cycles, %" PRIu64 " errors\n", cycle, errors);
  if (cycle >= kWatchdog) fail("watchdog", cycle, kWatchdog);
  dut->final();
  if (errors == 0) {
    std::printf("PASS mtr_io\n");
    return 0;
  }
  std::printf("FAIL mtr_io\n");
  return 1;
}
