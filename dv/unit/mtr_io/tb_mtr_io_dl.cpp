// Layer ring receive and reads, DL packets, FIFO room, dl_ant_m backpressure and soft reset.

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
constexpr int kAvecWords = kAnt;  // 32 bits per antenna
constexpr int kLvecWords = kLay;
constexpr int kLaneWords = kAnt / 4;
constexpr int kLingDepth = 2048;
constexpr int kLingCw = 12;  // LING_AW + 1
constexpr int kDlqDepth = 128;
constexpr int kBatch = 48;
constexpr int kOpToVec = 9;        // DL op to dlo_io_valid, the FIFO write is one cycle later
constexpr int kCommitHold = 13;    // a chosen vector counts this long after its op
constexpr int kPfLead = (3 * kAnt / 8 + 1) + (3 * kLay + 7) / 8 + 1 + 4;  // P_A + 4
constexpr int kResetCycles = 16;
constexpr uint64_t kWatchdog = 400000;

constexpr int kStOk = 0, kStDeadline = 2, kStOverflow = 3, kStLength = 4;

using Vec = std::vector<uint32_t>;

// One entry expected on dl_ant_m for a tenant.
struct Entry {
  Vec data;
  int user;
  bool last;
};

// A DL packet as the scheduler in this testbench sees it.
struct Packet {
  int jid;
  int user;
  int nvec;
  int sent = 0;
  int term_at = -1;  // vector index before which the packet is terminated
  uint64_t open_cycle;
};

struct Report {
  int jid;
  int status;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? std::strtoul(seed_arg + 6, nullptr, 10) : 1;
  std::printf("mtr_io DL ANT %d LAY %d TEN %d seed %u\n", kAnt, kLay, kTen, seed);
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
    dut->ul_ant_s_tvalid = 0;
    dut->lay_s_tvalid = 0;
    dut->lay_s_tlast = 0;
    dut->sch_io_rx_act = 0;
    dut->sch_io_rx_next_act = 0;
    dut->sch_io_rd_valid = 0;
    dut->sch_io_skip_valid = 0;
    dut->sch_io_open = 0;
    dut->dm_io_valid = 0;
    dut->sch_io_term_valid = 0;
    dut->llr_credit = 0;
    dut->llr_m_tready = 1;
    dut->sch_io_lrd_valid = 0;
    dut->sch_io_lskip_valid = 0;
    dut->dlo_io_valid = 0;
    dut->sch_io_dopen = 0;
    dut->sch_io_dopen_jid = 0;
    dut->sch_io_dopen_slot = 0;
    dut->sch_io_dopen_sym = 0;
    dut->sch_io_dterm_valid = 0;
    dut->dl_ant_m_tready = 0xF;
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
  dut->csr_ten_en = 0;
  dut->sch_csr_live = 0;
  dut->csr_ten_rst_next = 0;
  dut->csr_ten_in_rst_next = 0;
  dut->sch_io_lrx_act = 0;
  dut->sch_io_lrx_next_act = 0;
  // Tenant 2's four-vector ring is the last four words of the memory, so its overflow case fills
  // the top address. Tenant 3 stops short of it.
  const int ling_part = kLingDepth / kTen;
  uint64_t ling_base = 0, ling_size = 0;
  for (int t = 0; t < kTen; ++t) {
    const int base = t == 2 ? kLingDepth - 4 : t * ling_part;
    const int size = t == 2 ? 4 : t == 3 ? ling_part - 4 : ling_part;
    ling_base |= uint64_t(base) << (kLingCw * t);
    ling_size |= uint64_t(size) << (kLingCw * t);
  }
  dut->csr_host_aing_base = 0;
  dut->csr_host_aing_size = 0;
  dut->csr_host_egr_base = 0;
  dut->csr_host_egr_size = 0;
  dut->csr_host_ling_base = ling_base;
  dut->csr_host_ling_size = ling_size;
  for (int i = 0; i < 4; ++i) tick();
  if (dut->dl_ant_m_tvalid != 0) fail("dl_ant_m valid in reset", dut->dl_ant_m_tvalid, 0);
  dut->rst_n = 1;
  dut->csr_ten_en = (1u << kTen) - 1;
  tick();
  if (dut->io_sch_dlq_room != kDlqDepth) fail("room after reset", dut->io_sch_dlq_room, kDlqDepth);

  // PHASE 1: LAYER RING RECEIVE, POP AND SKIP
  {
    auto show = [&](int t, int slot, int sym, int nvec, int jid) {
      dut->sch_io_lrx_act = 1u << t;
      dut->sch_io_lrx_slot = uint32_t(slot) << (8 * t);
      dut->sch_io_lrx_sym = uint32_t(sym) << (4 * t);
      dut->sch_io_lrx_nvec = uint64_t(nvec) << (12 * t);
      dut->sch_io_lrx_jid = uint32_t(jid) << (4 * t);
      dut->sch_io_lrx_next_act = 0;
    };
    auto send = [&](int t, int slot, int sym, bool sos, bool last, uint32_t tag) {
      for (int w = 0; w < kLvecWords; ++w) dut->lay_s_tdata[w] = tag * 1000 + w;
      dut->lay_s_tvalid = 1;
      dut->lay_s_tlast = last;
      dut->lay_s_tid = t;
      dut->lay_s_tuser = (slot << 5) | (sos << 4) | sym;
    };
    auto lavail = [&](int t) { return int((dut->io_sch_lavail >> (kLingCw * t)) & ((1u << kLingCw) - 1)); };

    // tenant 1 receives 6 vectors with OK
    const int t = 1, nvec = 6;
    int status = -1, lay_drops = 0;
    for (int v = 0; v < nvec + 3; ++v) {
      idle();
      show(t, 9, 5, nvec, 3);
      if (v < nvec) send(t, 9, 5, v == 0, v == nvec - 1, 100 + v);
      tick();
      if ((dut->io_sch_lrx_done >> t) & 1) status = (dut->io_sch_lrx_status >> (4 * t)) & 0xF;
      if ((dut->io_csr_cnt_lay_drop >> t) & 1) ++lay_drops;
    }
    if (status != kStOk) fail("DL receive status", status, kStOk);
    if (lay_drops != 0) fail("layer drops of a matched job", lay_drops, 0);
    if (lavail(t) != nvec) fail("layer ring occupancy", lavail(t), nvec);
    if (dut->io_sch_avail != 0) fail("antenna rings touched by lay_s", 1, 0);

    // pop two, skip two, pop two
    const int order[4] = {0, 1, 4, 5};
    for (int k = 0; k < 4; ++k) {
      idle();
      if (k == 2) {
        dut->sch_io_lskip_valid = 1;
        dut->sch_io_lskip_tenant = t;
        dut->sch_io_lskip_cnt = 2;
        tick();
        idle();
      }
      dut->sch_io_lrd_valid = 1;
      dut->sch_io_lrd_tenant = t;
      tick();
      idle();
      tick();
      uint32_t want = uint32_t((100 + order[k]) * 1000 + 3);
      if (dut->io_ap_lvec[3] != want) fail("popped layer vector", dut->io_ap_lvec[3], want);
    }
    if (lavail(t) != 0) fail("layer ring after reads", lavail(t), 0);

    // a beat without a DL job is dropped and counted
    idle();
    send(0, 1, 1, true, true, 7);
    tick();
    idle();
    tick();
    int dropped = 0;
    for (int k = 0; k < 2; ++k) {
      if (dut->io_csr_cnt_lay_drop & 1) ++dropped;
      tick();
    }
    if (dropped != 1) fail("layer drop without job", dropped, 1);

    // tenant 2 has a 4-vector ring, the fifth vector ends the receive with OVERFLOW
    const int t2 = 2;
    status = -1;
    for (int v = 0; v < 8; ++v) {
      idle();
      show(t2, 3, 2, 6, 9);
      if (v < 6) send(t2, 3, 2, v == 0, v == 5, 300 + v);
      tick();
      if ((dut->io_sch_lrx_done >> t2) & 1) status = (dut->io_sch_lrx_status >> (4 * t2)) & 0xF;
      if (dut->io_sch_lrx_done & ~(1u << t2)) fail("receive report of another tenant", 1, 0);
    }
    if (status != kStOverflow) fail("overflow status", status, kStOverflow);
    if (lavail(t2) != 4) fail("full layer ring", lavail(t2), 4);
    if (lavail(t) != 0) fail("other tenant's ring after overflow", lavail(t), 0);

    // early TLAST on tenant 3 ends with LENGTH
    const int t3 = 3;
    status = -1;
    for (int v = 0; v < 5; ++v) {
      idle();
      show(t3, 4, 1, 5, 2);
      if (v < 2) send(t3, 4, 1, v == 0, v == 1, 400 + v);
      tick();
      if ((dut->io_sch_lrx_done >> t3) & 1) status = (dut->io_sch_lrx_status >> (4 * t3)) & 0xF;
    }
    if (status != kStLength) fail("length status", status, kStLength);

    // soft reset empties the ring of tenant 2 only, driven a cycle ahead
    idle();
    dut->csr_ten_rst_next = 1u << t2;
    tick();
    dut->csr_ten_rst_next = 0;
    tick();
    tick();
    if (lavail(t2) != 0) fail("layer ring after soft reset", lavail(t2), 0);
    if (lavail(t3) != 1) fail("layer ring of another tenant after reset", lavail(t3), 1);
    idle();
    dut->sch_io_lskip_valid = 1;
    dut->sch_io_lskip_tenant = t3;
    dut->sch_io_lskip_cnt = 1;
    tick();
    idle();
    tick();
    std::printf("layer ring: receive, pop, skip, overflow, length and reset done\n");
  }

  // PHASE 2: RANDOM DL PACKETS WITH LANE BACKPRESSURE AND SOFT RESETS
  std::vector<std::deque<Entry>> expect(kTen);
  std::vector<std::deque<Report>> reports(kTen);
  std::vector<std::deque<Packet>> open(kTen);    // packets the DUT holds open, oldest first
  std::vector<int> written(kTen, 0);             // vectors of the oldest packet in the FIFO
  std::vector<int> next_jid(kTen, 0);
  std::vector<int> reset_left(kTen, 0);
  uint32_t rst_coming = 0, in_rst_coming = 0;   // the soft reset of the next cycle
  std::vector<int> entries_out(kTen, 0), packets_closed(kTen, 0), resets(kTen, 0);
  int vec_prev = 0;
  uint64_t full_cycles = 0, held_cycles = 0;

  // lane capture of the entry on dl_ant_m
  Vec lane_data(kAvecWords, 0);
  uint32_t lane_done = 0;
  int lane_tid = 0, lane_user = 0, lane_last = 0;

  auto random_vec = [&]() {
    Vec v(kAvecWords);
    for (auto& w : v) w = uint32_t(rng());
    return v;
  };

  auto dl_cycle = [&](double ready_p, bool allow_new, double reset_p) {
    idle();
    uint32_t ready = 0;
    for (int k = 0; k < 4; ++k) {
      if (coin(ready_p)) ready |= 1u << k;
    }
    dut->dl_ant_m_tready = ready;

    // Soft reset, one at a time. It is chosen a cycle ahead, as mtr_csr gives it.
    const uint32_t rst_pulse = rst_coming, in_rst = in_rst_coming;
    for (int t = 0; t < kTen; ++t) {
      if (!((rst_pulse >> t) & 1)) continue;
      ++resets[t];
      // the oldest packet with entries gets a terminating entry, the rest vanish
      if (!open[t].empty() && written[t] > 0) {
        expect[t].push_back({Vec(kAvecWords, 0), open[t].front().user, true});
      }
      open[t].clear();
      written[t] = 0;
    }
    rst_coming = 0;
    in_rst_coming = 0;
    for (int t = 0; t < kTen; ++t) {
      if (reset_left[t] > 0) {
        in_rst_coming |= 1u << t;
        --reset_left[t];
      }
    }
    if (in_rst_coming == 0 && coin(reset_p)) {
      const int t = pick(0, kTen - 1);
      rst_coming = 1u << t;
      reset_left[t] = kResetCycles - 1;
    }
    dut->csr_ten_rst_next = rst_coming;
    dut->csr_ten_in_rst_next = in_rst_coming | rst_coming;
    const uint32_t in_reset = in_rst | rst_pulse;

    // room seen by the scheduler, less the vector still on its way
    int room = int(dut->io_sch_dlq_room) - vec_prev;
    if (room == 0) ++full_cycles;
    int t0 = pick(0, kTen - 1);
    bool term_sent = false, vec_sent = false;

    // term of an oldest packet
    for (int k = 0; k < kTen && !term_sent; ++k) {
      int t = (t0 + k) % kTen;
      if (open[t].empty() || ((in_reset >> t) & 1)) continue;
      Packet& p = open[t].front();
      if (p.sent != p.term_at || cycle < p.open_cycle + 1) continue;
      dut->sch_io_dterm_valid = 1;
      dut->sch_io_dterm_tenant = t;
      dut->sch_io_dterm_jid = p.jid;
      dut->sch_io_dterm_status = kStDeadline;
      if (written[t] > 0) expect[t].push_back({Vec(kAvecWords, 0), p.user, true});
      reports[t].push_back({p.jid, kStDeadline});
      open[t].pop_front();
      written[t] = 0;
      term_sent = true;
    }

    // one vector of an oldest packet, or a stray vector of a tenant in reset
    for (int k = 0; k < kTen && !vec_sent; ++k) {
      int t = (t0 + k) % kTen;
      if ((in_reset >> t) & 1) {
        if (coin(0.2)) {
          Vec v = random_vec();
          for (int w = 0; w < kAvecWords; ++w) dut->dlo_io_vec[w] = v[w];
          dut->dlo_io_valid = 1;
          dut->dlo_io_meta = t | (next_jid[t] << 2);
          vec_sent = true;
        }
        continue;
      }
      if (open[t].empty() || room < 1) continue;
      Packet& p = open[t].front();
      if (cycle < p.open_cycle + 1 || p.sent == p.term_at || !coin(0.7)) continue;
      bool lastj = p.sent == p.nvec - 1;
      Vec v = random_vec();
      for (int w = 0; w < kAvecWords; ++w) dut->dlo_io_vec[w] = v[w];
      dut->dlo_io_valid = 1;
      dut->dlo_io_meta = t | (p.jid << 2) | (uint32_t(lastj) << 15);
      expect[t].push_back({v, p.user, lastj});
      ++p.sent;
      ++written[t];
      vec_sent = true;
      if (lastj) {
        reports[t].push_back({p.jid, kStOk});
        open[t].pop_front();
        written[t] = 0;
      }
    }

    // a vector of a closed job is dropped
    if (!vec_sent && coin(0.05)) {
      int t = pick(0, kTen - 1);
      Vec v = random_vec();
      for (int w = 0; w < kAvecWords; ++w) dut->dlo_io_vec[w] = v[w];
      dut->dlo_io_valid = 1;
      dut->dlo_io_meta = t | (((next_jid[t] + 8) % 16) << 2);
      vec_sent = true;
    }

    // open, when the room covers the reservation
    if (allow_new && room - int(vec_sent) >= 1) {
      for (int k = 0; k < kTen; ++k) {
        int t = (t0 + k) % kTen;
        if (((in_reset >> t) & 1) || open[t].size() >= 2 || !coin(0.1)) continue;
        Packet p;
        p.jid = next_jid[t];
        next_jid[t] = (next_jid[t] + 1) % 16;
        p.user = (pick(0, 255) << 4) | pick(0, 13);
        p.nvec = pick(2, 40);
        if (coin(0.2)) p.term_at = pick(0, p.nvec - 1);
        p.open_cycle = cycle;
        dut->sch_io_dopen = 1u << t;
        dut->sch_io_dopen_jid = uint32_t(p.jid) << (4 * t);
        dut->sch_io_dopen_slot = uint32_t(p.user >> 4) << (8 * t);
        dut->sch_io_dopen_sym = uint32_t(p.user & 0xF) << (4 * t);
        open[t].push_back(p);
        break;
      }
    }
    vec_prev = vec_sent && dut->dlo_io_valid && !((in_reset >> (dut->dlo_io_meta & 3)) & 1);

    dut->eval();

    // dl_ant_m, every lane checked as it transfers
    const uint32_t valid = dut->dl_ant_m_tvalid;
    if (valid && (valid & ~ready)) ++held_cycles;
    for (int k = 0; k < 4; ++k) {
      if (!((valid >> k) & 1) || !((ready >> k) & 1)) continue;
      int tid = (dut->dl_ant_m_tid >> (2 * k)) & 3;
      int user = (dut->dl_ant_m_tuser >> (12 * k)) & 0xFFF;
      int last = (dut->dl_ant_m_tlast >> k) & 1;
      if (lane_done == 0) {
        lane_tid = tid;
        lane_user = user;
        lane_last = last;
      } else if (tid != lane_tid || user != lane_user || last != lane_last) {
        fail("lane sidebands differ", k, 0);
      }
      for (int w = 0; w < kLaneWords; ++w) {
        lane_data[k * kLaneWords + w] = dut->dl_ant_m_tdata[k * kLaneWords + w];
      }
      lane_done |= 1u << k;
    }
    if (lane_done == 0xF) {
      lane_done = 0;
      ++entries_out[lane_tid];
      if (expect[lane_tid].empty()) {
        fail("unexpected dl_ant_m entry, tenant", lane_tid, -1);
      } else {
        const Entry& e = expect[lane_tid].front();
        bool ok = e.user == lane_user && e.last == bool(lane_last) && e.data == lane_data;
        if (!ok) {
          fail("dl_ant_m entry mismatch, tenant", lane_tid, lane_tid);
          std::printf("  word0 got %08x expected %08x last %d/%d user %03x/%03x\n", lane_data[0],
                      e.data[0], lane_last, e.last, lane_user, e.user);
        }
        expect[lane_tid].pop_front();
      }
    }

    // close reports, in each tenant's order
    if (dut->io_sch_dclosed_valid) {
      int t = dut->io_sch_dclosed_tenant;
      if (reports[t].empty()) {
        fail("close report without packet, tenant", t, -1);
      } else {
        const Report& r = reports[t].front();
        if (int(dut->io_sch_dclosed_jid) != r.jid) fail("closed jid", dut->io_sch_dclosed_jid, r.jid);
        if (int(dut->io_sch_dclosed_status) != r.status) {
          fail("closed status", dut->io_sch_dclosed_status, r.status);
        }
        reports[t].pop_front();
        ++packets_closed[t];
      }
    }
    tick();
  };

  for (int i = 0; i < 30000 && cycle < kWatchdog; ++i) {
    double ready = (i / 3000) % 2 ? 0.95 : 0.3;
    dl_cycle(ready, true, 0.002);
  }
  // drain, and terminate what is still open
  for (int t = 0; t < kTen; ++t) {
    for (auto& p : open[t]) {
      if (p.term_at < 0 || p.term_at > p.sent) p.term_at = p.sent;
    }
  }
  for (int i = 0; i < 20000 && cycle < kWatchdog; ++i) {
    bool busy = false;
    for (int t = 0; t < kTen; ++t) {
      busy = busy || !open[t].empty() || !expect[t].empty() || !reports[t].empty() || reset_left[t] ||
             ((in_rst_coming >> t) & 1);
    }
    if (!busy) break;
    dl_cycle(0.9, false, 0.0);
  }
  for (int i = 0; i < 8; ++i) dl_cycle(1.0, false, 0.0);
  for (int t = 0; t < kTen; ++t) {
    if (!expect[t].empty()) fail("entries left after drain, tenant", t, -1);
    if (!reports[t].empty()) fail("reports left after drain, tenant", t, -1);
    std::printf("tenant %d entries %d packets %d resets %d\n", t, entries_out[t], packets_closed[t],
                resets[t]);
  }
  if (dut->io_sch_dlq_room != kDlqDepth) fail("room after drain", dut->io_sch_dlq_room, kDlqDepth);
  if (full_cycles == 0) fail("FIFO never filled", 0, 1);
  if (held_cycles == 0) fail("no lane ever held", 0, 1);
  std::printf("phase 2: %" PRIu64 " cycles with no room, %" PRIu64 " with a lane held\n", full_cycles,
              held_cycles);

  // PHASE 3: TWO DL BATCHES BACK TO BACK WITH DL_ANT_M READY
  // A scheduler model issues the batches of two jobs of one tenant. The next batch is offered when
  // the current one has PF_LEAD ops left, and it is ready when the room covers the vectors already
  // chosen and not yet written plus its own. Its ops follow the current batch's last op. Every batch
  // must be ready at its choice point so that the ops and the dl_ant_m beats run without a gap.
  {
    const int t = 1;
    const int jids[2] = {11, 12};
    const int users[2] = {(7 << 4) | 3, (7 << 4) | 4};
    const int batches = 4;  // two per job
    struct Op {
      uint64_t issue;
      int job;
      bool lastj;
      Vec data;
    };
    std::deque<Op> ops;
    std::deque<Entry> want;
    int chosen = 0, late_choices = 0, vectors_out = 0;
    uint64_t next_issue = 0, first_out = 0, last_out = 0;
    long min_room = kDlqDepth;

    idle();
    for (int j = 0; j < 2; ++j) {
      dut->sch_io_dopen = 1u << t;
      dut->sch_io_dopen_jid = uint32_t(jids[j]) << (4 * t);
      dut->sch_io_dopen_slot = uint32_t(users[j] >> 4) << (8 * t);
      dut->sch_io_dopen_sym = uint32_t(users[j] & 0xF) << (4 * t);
      tick();
      idle();
    }
    tick();
    const int room_open = kDlqDepth - 2;  // two packets reserve their last entry
    if (int(dut->io_sch_dlq_room) != room_open) fail("room with two packets open", dut->io_sch_dlq_room, room_open);

    for (int i = 0; i < 400; ++i) {
      idle();
      dut->dl_ant_m_tready = 0xF;

      // vectors chosen and not yet counted in the FIFO
      int inflight = 0;
      for (const Op& op : ops) {
        if (cycle < op.issue + kCommitHold) ++inflight;
      }
      const long room = long(dut->io_sch_dlq_room);
      if (i > 0 && room < min_room) min_room = room;

      // choice point: PF_LEAD ops of the current batch left, or no current batch
      const bool offered = chosen == 0 || cycle + kPfLead >= next_issue;
      const bool ready = room >= inflight + kBatch;
      if (chosen < batches && offered && !ready) ++late_choices;
      if (chosen < batches && offered && ready) {
        const int job = chosen / 2;
        const uint64_t start = std::max<uint64_t>(next_issue, cycle + 1);
        for (int v = 0; v < kBatch; ++v) {
          Op op{start + v, job, (chosen % 2 == 1) && v == kBatch - 1, Vec(kAvecWords)};
          for (auto& w : op.data) w = uint32_t(rng());
          want.push_back({op.data, users[job], op.lastj});
          ops.push_back(op);
        }
        next_issue = start + kBatch;
        ++chosen;
      }

      // the vector of the op issued kOpToVec cycles ago
      for (const Op& op : ops) {
        if (op.issue + kOpToVec == cycle) {
          for (int w = 0; w < kAvecWords; ++w) dut->dlo_io_vec[w] = op.data[w];
          dut->dlo_io_valid = 1;
          dut->dlo_io_meta = t | (jids[op.job] << 2) | (uint32_t(op.lastj) << 15);
        }
      }
      while (!ops.empty() && ops.front().issue + kCommitHold + 1 < cycle) ops.pop_front();

      dut->eval();
      if (dut->dl_ant_m_tvalid == 0xF) {
        int user = dut->dl_ant_m_tuser & 0xFFF;
        int last = dut->dl_ant_m_tlast & 1;
        Vec got(kAvecWords);
        for (int w = 0; w < kAvecWords; ++w) got[w] = dut->dl_ant_m_tdata[w];
        if (want.empty()) {
          fail("beat beyond the two jobs", vectors_out, -1);
        } else {
          const Entry& e = want.front();
          if (e.data != got || e.user != user || e.last != bool(last) || int(dut->dl_ant_m_tid & 3) != t) {
            fail("back-to-back beat mismatch, index", vectors_out, vectors_out);
          }
          want.pop_front();
        }
        if (vectors_out == 0) first_out = cycle;
        last_out = cycle;
        ++vectors_out;
      }
      if (dut->io_sch_dclosed_valid) {
        int j = int(dut->io_sch_dclosed_jid) == jids[0] ? 0 : 1;
        if (int(dut->io_sch_dclosed_jid) != jids[j] || dut->io_sch_dclosed_status != kStOk) {
          fail("back-to-back close report", dut->io_sch_dclosed_jid, jids[j]);
        }
      }
      tick();
    }
    if (late_choices != 0) fail("DL batches that missed their choice point", late_choices, 0);
    if (vectors_out != batches * kBatch) fail("back-to-back beats out", vectors_out, batches * kBatch);
    if (vectors_out > 0 && last_out - first_out + 1 != uint64_t(vectors_out)) {
      fail("cycles from first to last beat", long(last_out - first_out + 1), vectors_out);
    }
    if (dut->io_sch_dlq_room != kDlqDepth) fail("room after the two jobs", dut->io_sch_dlq_room, kDlqDepth);
    std::printf("phase 3: %d DL vectors in %" PRIu64 " cycles, lowest room %ld\n", vectors_out,
                last_out - first_out + 1, min_room);
  }

  std::printf("%" PRIu64 " cycles, %" PRIu64 " errors\n", cycle, errors);
  if (cycle >= kWatchdog) fail("watchdog", cycle, kWatchdog);
  dut->final();
  if (errors == 0) {
    std::printf("PASS mtr_io DL\n");
    return 0;
  }
  std::printf("FAIL mtr_io DL\n");
  return 1;
}
