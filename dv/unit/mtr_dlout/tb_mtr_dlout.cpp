// mtr_dlout against the reference model: gain, rounding, saturation, clip counters, power reports
// and the copy of committed DL gains at the start of a DL job, which the scheduler marks on the
// job's first vector. The model sees each job by a serial number that never repeats.

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "../../model/mtr_model.h"
#include "Vmtr_dlout.h"
#include "verilated.h"

namespace {

constexpr int kAnt = PARAM_ANT;
constexpr int kLay = PARAM_LAY;
constexpr int kTen = PARAM_TEN;
constexpr int kLatency = 3;
constexpr int kCountStage = 4;  // counters see a vector this many cycles after the input
constexpr int kResetCycles = 16;
constexpr int kBatch = 48;       // largest batch
constexpr int kFirstBit = 13;    // OPM_FIRST_BIT
constexpr int kLastBatchBit = 14;  // OPM_LASTB_BIT
constexpr uint64_t kWatchdog = 400000;

struct InFlight {
  uint64_t out_cycle;
  uint32_t meta;
  std::vector<uint32_t> z;  // expected {zQ, zI} per antenna
};

// Pulses to mtr_csr two cycles after the vector leaves.
struct Pulse {
  uint64_t cycle;
  uint32_t report;
  uint32_t clip;
  int jid;
};

// A vector placed on a given cycle by a directed phase.
struct Forced {
  int tenant;
  int jid;
  bool last;
  bool first;    // first vector of its batch
  bool counted;  // from the reset window the phase placed around it
  bool job_start;  // first vector of the job, ap_dl_job_start
};

struct Job {
  int jid;
  int serial;
  int nvec;
  int sent = 0;
  int abort_at = -1;  // index at which the job is dropped without its last vector
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_dlout ANT %d LAY %d TEN %d seed %u\n", kAnt, kLay, kTen, seed);
  std::mt19937_64 rng(seed);
  auto coin = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  auto pick = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };

  mtr::Sizes sizes;
  sizes.ant = kAnt;
  sizes.lay = kLay;
  sizes.ten = kTen;
  mtr::DlOut ref(sizes);

  auto dut = std::make_unique<Vmtr_dlout>(context.get());
  uint64_t cycle = 0, errors = 0;
  auto fail = [&](const char* what, long got, long expected) {
    if (errors++ < 20) {
      std::printf("FAIL cycle %" PRIu64 " %s: got %ld expected %ld\n", cycle, what, got, expected);
    }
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

  // GAINS
  // Unity, zero, the extremes and random values, so that both saturation limits are reached.
  std::vector<std::vector<uint32_t>> gain(kTen, std::vector<uint32_t>(kAnt));
  auto random_gain = [&]() -> uint32_t {
    switch (pick(0, 5)) {
      case 0:
        return 0x00004000u;
      case 1:
        return 0x80008000u;
      case 2:
        return 0x7FFF7FFFu;
      case 3:
        return uint32_t(pick(0, 0xFFFF)) << 16;
      default:
        return uint32_t(rng());
    }
  };
  for (auto& g : gain) {
    for (auto& v : g) v = random_gain();
  }

  // TENANT PAGES
  // The bench stands in for mtr_csr: a commit marks the shadow gains pending, and a take pulse
  // copies the shadow gains of the cycle before it into the committed ones.
  std::vector<std::vector<uint32_t>> shadow = gain, shadow_prev = gain, taken = gain;
  uint32_t pending = 0, take_due = 0, take_next = 0;
  uint64_t commits = 0, takes = 0, held_pending = 0, take_hold = 0;
  int job_serial = 0;
  std::vector<int> cur_job(kTen, 0);
  auto drive_gains = [&]() {
    for (int t = 0; t < kTen; ++t) {
      for (int a = 0; a < kAnt; ++a) {
        dut->csr_cfg_dl_gain[t * kAnt + a] = gain[t][a];
        dut->csr_cfg_dl_gain_shadow[t * kAnt + a] = shadow[t][a];
      }
    }
    dut->csr_cfg_dl_gain_pending = pending;
  };
  // Gains of a batch from its first vector: the shadow gains at the start of a DL job of a tenant
  // with a pending copy out of soft reset, the gains just taken in the cycle after a take, and
  // the committed gains otherwise.
  auto batch_gains = [&](int t, bool start, bool resetting) {
    if ((take_due >> t) & 1) {
      ++take_hold;
      return taken[t];
    }
    if (start && ((pending >> t) & 1) && !resetting) {
      take_next |= 1u << t;
      taken[t] = shadow[t];
      ++takes;
      return shadow[t];
    }
    if (!start && ((pending >> t) & 1)) ++held_pending;
    return gain[t];
  };

  // RESET
  dut->rst_n = 0;
  dut->ap_dl_valid = 0;
  dut->ap_dl_job_start = 0;
  dut->csr_dlo_rd_valid = 0;
  dut->csr_ten_rst = 0;
  dut->csr_ten_in_rst = 0;
  drive_gains();
  for (int i = 0; i < 4; ++i) tick();
  dut->rst_n = 1;
  tick();

  std::deque<InFlight> pipe;
  std::deque<Pulse> pulses;
  std::vector<std::deque<Job>> jobs(kTen);
  std::vector<int> next_jid(kTen, 0), reset_left(kTen, 0);
  // The previous job of each tenant, for job starts that repeat its id.
  std::vector<int> prev_jid(kTen, -1);
  std::vector<bool> prev_open(kTen, false);
  uint64_t repeated_takes = 0, repeated_restarts = 0;
  auto job_begins = [&](int t, int jid) {
    if (jid == prev_jid[t] && prev_open[t]) ++repeated_restarts;
    if (jid == prev_jid[t] && ((pending >> t) & 1) && !((take_due >> t) & 1)) ++repeated_takes;
    prev_jid[t] = jid;
    prev_open[t] = true;
    cur_job[t] = ++job_serial;
  };
  std::vector<uint64_t> last_vec_cycle(kTen, 0);
  // The vectors of a batch arrive with no other vector between them, and the
  // gains of the batch are those driven with its first vector.
  std::vector<std::vector<uint32_t>> sampled = gain;
  int batch_tenant = -1, batch_left = 0;
  uint64_t gain_changes = 0, first_cycle_changes = 0, next_cycle_changes = 0;
  int change_next = -1;
  uint64_t vectors = 0, clips_seen = 0, reports_seen = 0, reads = 0, edge_counted = 0;

  auto to_cvec = [](const std::vector<uint32_t>& words) {
    mtr::CVec v(words.size());
    for (size_t a = 0; a < words.size(); ++a) {
      v[a].re = int16_t(words[a] & 0xFFFFu);
      v[a].im = int16_t(words[a] >> 16);
    }
    return v;
  };
  auto to_word = [](const mtr::CInt& c) {
    return (uint32_t(uint16_t(c.im)) << 16) | uint16_t(c.re);
  };

  // One cycle: maybe a vector, maybe a soft reset, then the output check. A directed phase
  // passes the tenant to reset in this cycle and the vector to send instead.
  auto run_cycle = [&](bool allow_new, double reset_p, int force_reset = -1, const Forced* forced = nullptr) {
    dut->ap_dl_valid = 0;
    dut->ap_dl_job_start = 0;
    dut->csr_dlo_rd_valid = 0;
    take_next = 0;

    // shadow writes and commits now and then
    if (allow_new && coin(0.02)) {
      const int t = pick(0, kTen - 1);
      shadow[t][size_t(pick(0, kAnt - 1))] = random_gain();
      if (coin(0.1)) {
        for (auto& v : shadow[t]) v = random_gain();
      }
    }
    if (allow_new && coin(0.004)) {
      pending |= 1u << pick(0, kTen - 1);
      ++commits;
    }
    drive_gains();

    // new gains now and then, also inside a batch, which must keep its sampled ones
    int changed = -1;
    if (change_next >= 0) {
      for (auto& v : gain[change_next]) v = random_gain();
      drive_gains();
      if (batch_tenant == change_next) ++next_cycle_changes;
      changed = change_next;
      change_next = -1;
    } else if (allow_new && coin(0.004)) {
      const int t = pick(0, kTen - 1);
      changed = t;
      for (auto& v : gain[t]) v = random_gain();
      drive_gains();
      if (batch_tenant == t) ++gain_changes;
    }

    uint32_t in_rst = 0, rst_pulse = 0;
    for (int t = 0; t < kTen; ++t) {
      if (reset_left[t] > 0) {
        in_rst |= 1u << t;
        --reset_left[t];
      }
    }
    if (force_reset >= 0) {
      rst_pulse = 1u << force_reset;
      reset_left[force_reset] = kResetCycles - 1;
      jobs[force_reset].clear();
      prev_open[force_reset] = false;
      ref.soft_reset(force_reset);
      if (batch_tenant == force_reset) batch_tenant = -1;
    } else if (in_rst == 0 && coin(reset_p)) {
      int t = pick(0, kTen - 1);
      // the model is told about the reset with the vectors it already counted
      if (cycle >= last_vec_cycle[t] + kCountStage + 1) {
        rst_pulse = 1u << t;
        reset_left[t] = kResetCycles - 1;
        jobs[t].clear();
        prev_open[t] = false;
        ref.soft_reset(t);
        if (batch_tenant == t) batch_tenant = -1;
      }
    }
    dut->csr_ten_rst = rst_pulse;
    dut->csr_ten_in_rst = in_rst;
    const uint32_t in_reset = in_rst | rst_pulse;

    if (forced) {
      const int t = forced->tenant;
      const bool counted = forced->counted;
      std::vector<uint32_t> y(kAnt);
      for (auto& w : y) w = uint32_t(rng());
      const uint32_t meta = uint32_t(t) | (uint32_t(forced->jid) << 2) | (uint32_t(forced->first) << kFirstBit) |
                            (uint32_t(forced->last) << 15) | (2u << 16);
      for (int a = 0; a < kAnt; ++a) dut->ap_dl_y[a] = y[a];
      dut->ap_dl_valid = 1;
      dut->ap_dl_meta = meta;
      dut->ap_dl_job_start = forced->job_start;
      if (forced->job_start && !((in_reset >> t) & 1)) job_begins(t, forced->jid);
      if (forced->job_start && ((in_reset >> t) & 1)) cur_job[t] = ++job_serial;
      if (forced->first) sampled[t] = batch_gains(t, forced->job_start, (in_reset >> t) & 1);
      if (forced->last) prev_open[t] = false;
      mtr::DlOut::Result r = ref.step(t, forced->jid, forced->job_start, forced->last, to_cvec(y), sampled[t], counted);
      InFlight f;
      f.out_cycle = cycle + kLatency;
      f.meta = meta;
      for (const auto& z : r.z) f.z.push_back(to_word(z));
      pipe.push_back(f);
      pulses.push_back({cycle + kCountStage + 1, uint32_t(r.report) << t, uint32_t(r.any_clip) << t, forced->jid});
      if (counted) {
        for (bool c : r.clip) clips_seen += c;
        reports_seen += r.report;
        ++edge_counted;
      }
      last_vec_cycle[t] = cycle;
      ++vectors;
    } else if (allow_new && coin(0.8)) {
      int t = batch_tenant >= 0 ? batch_tenant : pick(0, kTen - 1);
      bool resetting = (in_reset >> t) & 1;
      // vectors in a reset are sent only where the whole count stage also falls inside it
      if (!resetting || reset_left[t] > kCountStage + 1) {
        if (jobs[t].empty()) {
          // A quarter of the jobs keep the id of the job before, as after fifteen jobs that
          // never reached the array.
          Job j;
          j.jid = next_jid[t];
          j.serial = 0;
          if (coin(0.75)) next_jid[t] = (next_jid[t] + 1) % 16;
          j.nvec = pick(1, 60);
          if (coin(0.15)) j.abort_at = pick(0, j.nvec - 1);
          jobs[t].push_back(j);
        }
        Job& j = jobs[t].front();
        if (j.sent == j.abort_at) {
          jobs[t].pop_front();
          batch_tenant = -1;
        } else {
          bool last = j.sent == j.nvec - 1;
          const bool first = batch_tenant < 0;
          const bool job_start = j.sent == 0;
          if (job_start) {
            if (!resetting) job_begins(t, j.jid);
            if (resetting) cur_job[t] = ++job_serial;
            j.serial = cur_job[t];
          }
          if (first) {
            batch_tenant = t;
            batch_left = std::min(pick(1, kBatch), j.nvec - j.sent);
            // now and then new gains on the port in the cycle of the first vector, which it must take
            if (changed != t && coin(0.05)) {
              for (auto& v : gain[t]) v = random_gain();
              drive_gains();
              changed = t;
            }
            sampled[t] = batch_gains(t, job_start, resetting);
            if (changed == t) ++first_cycle_changes;
            // and in the cycle after it, which it must not take
            if (changed != t && coin(0.05)) change_next = t;
          }
          const bool last_of_batch = batch_left == 1;
          std::vector<uint32_t> y(kAnt);
          const int scale = pick(0, 2);
          for (auto& w : y) {
            if (scale == 0) {
              w = uint32_t(rng());
            } else {
              int lim = scale == 1 ? 2048 : 64;
              w = (uint32_t(uint16_t(pick(-lim, lim))) << 16) | uint16_t(pick(-lim, lim));
            }
          }
          uint32_t meta = uint32_t(t) | (uint32_t(j.jid) << 2) | (uint32_t(first) << kFirstBit) |
                          (uint32_t(last_of_batch) << kLastBatchBit) | (uint32_t(last) << 15) | (2u << 16);
          for (int a = 0; a < kAnt; ++a) dut->ap_dl_y[a] = y[a];
          dut->ap_dl_valid = 1;
          dut->ap_dl_meta = meta;
          dut->ap_dl_job_start = job_start;
          mtr::DlOut::Result r = ref.step(t, j.jid, job_start, last, to_cvec(y), sampled[t], !resetting);
          if (last) prev_open[t] = false;
          if (--batch_left == 0) batch_tenant = -1;
          InFlight f;
          f.out_cycle = cycle + kLatency;
          f.meta = meta;
          for (const auto& z : r.z) f.z.push_back(to_word(z));
          pipe.push_back(f);
          pulses.push_back({cycle + kCountStage + 1, uint32_t(r.report) << t,
                            uint32_t(r.any_clip) << t, j.jid});
          if (!resetting) {
            for (bool c : r.clip) clips_seen += c;
            reports_seen += r.report;
          }
          last_vec_cycle[t] = cycle;
          ++vectors;
          ++j.sent;
          if (last) {
            jobs[t].pop_front();
            batch_tenant = -1;
          }
        }
      }
    }

    dut->eval();
    if (dut->dlo_csr_gain_take != take_due) fail("gain take pulse", dut->dlo_csr_gain_take, take_due);
    for (int t = 0; t < kTen; ++t) {
      if ((take_due >> t) & 1) {
        gain[t] = shadow_prev[t];
        pending &= ~(1u << t);
      }
    }
    shadow_prev = shadow;
    take_due = take_next;
    if (dut->dlo_io_valid) {
      if (pipe.empty() || pipe.front().out_cycle != cycle) {
        fail("vector out of nowhere", 1, 0);
      } else {
        const InFlight& f = pipe.front();
        if (dut->dlo_io_meta != f.meta) fail("meta", dut->dlo_io_meta, f.meta);
        for (int a = 0; a < kAnt; ++a) {
          if (dut->dlo_io_vec[a] != f.z[a]) {
            fail("antenna sample", dut->dlo_io_vec[a], f.z[a]);
            break;
          }
        }
        pipe.pop_front();
      }
    } else if (!pipe.empty() && pipe.front().out_cycle == cycle) {
      fail("missing vector", 0, 1);
      pipe.pop_front();
    }
    uint32_t want_report = 0, want_clip = 0;
    int want_jid = -1;
    if (!pulses.empty() && pulses.front().cycle == cycle) {
      want_report = pulses.front().report;
      want_clip = pulses.front().clip;
      if (want_report) want_jid = pulses.front().jid;
      pulses.pop_front();
    }
    if (dut->dlo_csr_report != want_report) fail("report pulse", dut->dlo_csr_report, want_report);
    if (dut->dlo_csr_clip != want_clip) fail("clip pulse", dut->dlo_csr_clip, want_clip);
    if (want_jid >= 0 && int(dut->dlo_csr_report_jid) != want_jid) {
      fail("report jid", dut->dlo_csr_report_jid, want_jid);
    }
    tick();
  };

  // Reads happen with the pipeline empty, so every counted vector is in the model first.
  auto read = [&](int t, int sel, int a) {
    dut->ap_dl_valid = 0;
    dut->ap_dl_job_start = 0;
    dut->csr_dlo_rd_valid = 1;
    dut->csr_dlo_rd_tenant = t;
    dut->csr_dlo_rd_sel = sel;
    dut->csr_dlo_rd_ant = a;
    tick();
    dut->csr_dlo_rd_valid = 0;
    dut->eval();
    uint32_t got = dut->dlo_csr_rd_data;
    uint32_t want = sel ? ref.power(t, a) : ref.read_clip(t, a);
    ++reads;
    if (got != want) fail(sel ? "power report" : "clip counter", got, want);
    tick();
  };
  auto quiet = [&]() {
    for (int i = 0; i < kCountStage + 2; ++i) run_cycle(false, 0.0);
  };

  // PHASES
  for (int round = 0; round < 60 && cycle < kWatchdog; ++round) {
    for (int i = 0; i < 400; ++i) run_cycle(true, round % 3 == 2 ? 0.01 : 0.0);
    quiet();
    for (int k = 0; k < 24; ++k) read(pick(0, kTen - 1), pick(0, 1), pick(0, kAnt - 1));
    // a whole tenant page now and then, so every antenna's counter is cleared and checked
    if (round % 10 == 9) {
      int t = pick(0, kTen - 1);
      for (int a = 0; a < kAnt; ++a) {
        read(t, 0, a);
        read(t, 1, a);
      }
      for (int a = 0; a < kAnt; ++a) read(t, 0, a);
    }
    if (round % 20 == 19) {
      for (auto& g : gain) {
        for (auto& v : g) v = random_gain();
      }
      drive_gains();
    }
  }
  while ((!pipe.empty() || !pulses.empty()) && cycle < kWatchdog) run_cycle(false, 0.0);

  // SOFT RESET WINDOW EDGES
  // The window is the 16 cycles from the csr_ten_rst pulse, and a vector counts when its
  // tenant is out of it in the count stage. One vector per cycle arrives from eight cycles
  // before the pulse to four past the window, so the count stage and the arrival each meet
  // the first and the last cycle of the window. The job's last vector moves over the edges.
  const int last_offsets[] = {-6, -5, -4, 0, 11, 12, 15, 16};
  const int first_offset = -8, end_offset = kResetCycles + 4;
  const uint64_t counted_before = edge_counted;
  for (int k = 0; k < 8 && cycle < kWatchdog; ++k) {
    const int t = k % kTen;
    for (auto& v : gain[t]) v = random_gain();
    drive_gains();
    for (int i = 0; i < kCountStage + 2; ++i) run_cycle(false, 0.0);
    const int jid_a = next_jid[t];
    const int jid_b = (jid_a + 1) % 16;
    next_jid[t] = (jid_a + 2) % 16;
    for (int offset = first_offset; offset <= end_offset; ++offset) {
      const int stage = offset + kCountStage;
      Forced f;
      f.tenant = t;
      f.jid = offset <= last_offsets[k] ? jid_a : jid_b;
      f.last = offset == last_offsets[k] || offset == end_offset;
      f.first = offset == first_offset || offset == last_offsets[k] + 1;
      f.job_start = f.first;
      f.counted = stage < 0 || stage > kResetCycles - 1;
      run_cycle(false, 0.0, offset == 0 ? t : -1, &f);
    }
    quiet();
    for (int a = 0; a < kAnt; ++a) {
      read(t, 0, a);
      read(t, 1, a);
    }
  }
  std::printf("soft reset window edges: %" PRIu64 " of %d vectors counted\n", edge_counted - counted_before,
              8 * (end_offset - first_offset + 1));

  // TAKE FOLLOWED AT ONCE BY ANOTHER BATCH
  // A one-vector batch starts a job of a tenant with a pending copy, and the next batch of the
  // tenant, of the same job or of a new one, follows in the next cycle, while the committed gains
  // are still the old ones. A shadow write lands in that next cycle and must stay out of the copy.
  for (int k = 0; k < 2 * kTen && cycle < kWatchdog; ++k) {
    const int t = k % kTen;
    for (auto& v : shadow[t]) v = random_gain();
    pending |= 1u << t;
    for (int i = 0; i < kCountStage + 2; ++i) run_cycle(false, 0.0);
    const int jid_a = next_jid[t];
    const int jid_b = (jid_a + 1) % 16;
    const int jid_c = (jid_a + 2) % 16;
    next_jid[t] = (jid_a + 3) % 16;
    const Forced sequence[] = {{t, jid_a, false, true, true, true},
                               {t, k < kTen ? jid_a : jid_b, false, true, true, k >= kTen},
                               {t, jid_c, true, true, true, true}};
    for (int i = 0; i < 3; ++i) {
      if (i == 1) shadow[t][size_t(pick(0, kAnt - 1))] = random_gain();
      run_cycle(false, 0.0, -1, &sequence[i]);
    }
    quiet();
  }

  // CLIP COUNTER SATURATION
  // Tenant 0 sends vectors of one job until every antenna has passed 65,535 clips.
  for (int t = 0; t < kTen; ++t) jobs[t].clear();
  for (auto& v : gain[0]) v = 0x7FFF7FFFu;
  pending = 0;
  drive_gains();
  for (int a = 0; a < kAnt; ++a) read(0, 0, a);
  {
    Job j;
    j.jid = next_jid[0];
    j.serial = ++job_serial;
    j.nvec = 65600;
    jobs[0].push_back(j);
    const int saturate_run = 65600;
    for (int i = 0; i < saturate_run && cycle < kWatchdog; ++i) {
      dut->ap_dl_valid = 1;
      // no last-of-job bit, because a job this long is outside the power sum's range
      const bool last = false;
      uint32_t meta = (uint32_t(j.jid) << 2) | (uint32_t(i % kBatch == 0) << kFirstBit) | (2u << 16);
      std::vector<uint32_t> y(kAnt, 0x40004000u);
      for (int a = 0; a < kAnt; ++a) dut->ap_dl_y[a] = y[a];
      dut->ap_dl_meta = meta;
      dut->ap_dl_job_start = i == 0;
      dut->csr_ten_rst = 0;
      dut->csr_ten_in_rst = 0;
      dut->csr_dlo_rd_valid = 0;
      ref.step(0, j.jid, i == 0, last, to_cvec(y), gain[0], true);
      tick();
    }
    dut->ap_dl_valid = 0;
    dut->ap_dl_job_start = 0;
    for (int i = 0; i < kCountStage + 2; ++i) tick();
    for (int a = 0; a < kAnt; ++a) read(0, 0, a);
    jobs[0].clear();
    std::printf("clip counters read after %d clipping vectors\n", saturate_run);
  }

  std::printf("%" PRIu64 " vectors, %" PRIu64 " clipped samples, %" PRIu64 " reports, %" PRIu64
              " reads, %" PRIu64 " gain changes inside a batch\n",
              vectors, clips_seen, reports_seen, reads, gain_changes);
  if (clips_seen == 0) fail("no clip was exercised", 0, 1);
  if (gain_changes == 0) fail("no gain change inside a batch of its tenant", 0, 1);
  std::printf("%" PRIu64 " gain changes in the cycle of a batch's first vector\n", first_cycle_changes);
  if (first_cycle_changes == 0) fail("no gain change in the cycle of a batch's first vector", 0, 1);
  std::printf("%" PRIu64 " gain changes in the cycle after a batch's first vector\n", next_cycle_changes);
  if (next_cycle_changes == 0) fail("no gain change in the cycle after a batch's first vector", 0, 1);
  if (reports_seen == 0) fail("no report was latched", 0, 1);
  std::printf("%" PRIu64 " commits, %" PRIu64 " takes at a DL job start, %" PRIu64
              " batches of a running job kept the committed gains while a copy was pending, %" PRIu64
              " batches in the cycle after a take\n",
              commits, takes, held_pending, take_hold);
  if (takes == 0) fail("no gain copy was taken", 0, 1);
  if (held_pending == 0) fail("no running job met a pending copy", 0, 1);
  if (take_hold == 0) fail("no batch started in the cycle after a take", 0, 1);
  std::printf("%" PRIu64 " jobs with the id of their tenant's open previous job restarted the power sum, %" PRIu64
              " with the id of the previous job took a pending copy\n",
              repeated_restarts, repeated_takes);
  if (repeated_restarts == 0) fail("no job with the id of an aborted previous job", 0, 1);
  if (repeated_takes == 0) fail("no job with the previous job's id met a pending copy", 0, 1);
  std::printf("%" PRIu64 " cycles, %" PRIu64 " errors\n", cycle, errors);
  if (cycle >= kWatchdog) fail("watchdog", cycle, kWatchdog);
  dut->final();
  if (errors == 0) {
    std::printf("PASS mtr_dlout\n");
    return 0;
  }
  std::printf("FAIL mtr_dlout\n");
  return 1;
}
