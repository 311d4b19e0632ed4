#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace tb {

namespace {

uint64_t ul_tuser(int slot, bool sos, int symbol) {
  return (uint64_t(slot & 0xFF) << 5) | (uint64_t(sos) << 4) | uint64_t(symbol & 0xF);
}

}  // namespace

// ANTENNA LANES
bool AntDriver::idle() const {
  if (!queue_.empty()) return false;
  for (int t = 0; t < kTen; ++t) {
    if (!timed_[t].empty()) return false;
  }
  return true;
}

size_t AntDriver::pending() const {
  size_t n = queue_.size();
  for (int t = 0; t < kTen; ++t) n += timed_[t].size();
  return n;
}

void AntDriver::flush() {
  queue_.clear();
  for (int t = 0; t < kTen; ++t) timed_[t].clear();
  presenting_ = false;
}

void AntDriver::flush_tenant(int t) {
  if (presenting_ && source_ == t) {
    timed_[t].erase(timed_[t].begin() + 1, timed_[t].end());
  } else {
    timed_[t].clear();
  }
}

const AntVector* AntDriver::front() const {
  if (source_ < 0) return &queue_.front();
  return &timed_[source_].front().v;
}

void AntDriver::drive() {
  Vmtr_top* dut = env_.dut;
  if (!presenting_ && !queue_.empty() && (gap_prob <= 0.0 || env_.uniform() >= gap_prob)) {
    presenting_ = true;
    source_ = -1;
  }
  for (int k = 0; k < kTen && !presenting_; ++k) {
    int t = (next_tenant_ + k) % kTen;
    if (!timed_[t].empty() && timed_[t].front().cycle <= env_.cycle()) {
      presenting_ = true;
      source_ = t;
      next_tenant_ = (t + 1) % kTen;
    }
  }
  if (!presenting_) {
    dut->ul_ant_s_tvalid = 0;
    // Payload is don't-care while invalid, so scramble it.
    for (int w = 0; w < kLanes * kLaneWords; ++w) dut->ul_ant_s_tdata[w] = uint32_t(env_.rng());
    return;
  }
  const AntVector& v = *front();
  uint64_t tuser = 0;
  uint32_t tid = 0;
  uint32_t tlast = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    int slot = v.slot;
    int tenant = v.tenant;
    bool last = v.last;
    if (lane == v.odd_lane) {
      if (v.odd_field == 0) slot ^= 1;
      if (v.odd_field == 1) tenant ^= 1;
      if (v.odd_field == 2) last = !last;
    }
    tuser |= ul_tuser(slot, v.sos, v.symbol) << (13 * lane);
    tid |= uint32_t(tenant & 3) << (2 * lane);
    tlast |= uint32_t(last) << lane;
    for (int i = 0; i < kLaneAnt; ++i) {
      dut->ul_ant_s_tdata[lane * kLaneWords + i] = pack(v.ant[lane * kLaneAnt + i]);
    }
  }
  dut->ul_ant_s_tvalid = v.lane_mask & 0xF;
  dut->ul_ant_s_tuser = tuser;
  dut->ul_ant_s_tid = tid;
  dut->ul_ant_s_tlast = tlast;
}

void AntDriver::sample() {
  Vmtr_top* dut = env_.dut;
  fired_ = false;
  unsigned ready = dut->ul_ant_s_tready & 0xF;
  if (!env_.in_reset() && ready != 0xF) {
    env_.fail("ul_ant_s_tready not high on every lane out of reset");
  }
  if (!presenting_) return;
  const AntVector& v = *front();
  if ((ready & v.lane_mask) == v.lane_mask) {
    fired_ = true;
    env_.progress();
    if (v.lane_mask == 0) {
      // idle slot
    } else if (v.lane_mask == 0xF && v.odd_lane < 0) {
      ++sent;
      if (on_accept) on_accept(v, env_.cycle());
    } else {
      ++misaligned_sent;
    }
  }
}

void AntDriver::after_edge() {
  if (fired_) {
    if (source_ < 0)
      queue_.pop_front();
    else
      timed_[source_].pop_front();
    presenting_ = false;
  }
}

// CHANNEL ESTIMATES
void EstDriver::drive() {
  Vmtr_top* dut = env_.dut;
  if (!presenting_ && !queue_.empty() && (gap_prob <= 0.0 || env_.uniform() >= gap_prob)) {
    presenting_ = true;
  }
  if (!presenting_) {
    dut->est_s_tvalid = 0;
    for (int w = 0; w < kBeatWords; ++w) dut->est_s_tdata[w] = uint32_t(env_.rng());
    return;
  }
  const EstRow& r = queue_.front();
  for (int l = 0; l < kLay; ++l) dut->est_s_tdata[l] = pack(r.lay[l]);
  dut->est_s_tvalid = 1;
  dut->est_s_tlast = r.last;
  dut->est_s_tid = r.tenant & 3;
  dut->est_s_tuser = uint16_t(((r.slot & 0xFF) << 8) | (r.group & 0xFF));
}

void EstDriver::sample() {
  fired_ = false;
  ready_seen = env_.dut->est_s_tready;
  if (!presenting_) return;
  if (env_.dut->est_s_tready) {
    fired_ = true;
    ++sent;
    last_beat_cycle = env_.cycle();
    env_.progress();
  } else if (!env_.in_reset()) {
    ++stall_cycles;
  }
}

void EstDriver::after_edge() {
  if (fired_) {
    queue_.pop_front();
    presenting_ = false;
  }
}

// LAYER SYMBOLS
bool LayDriver::idle() const { return pending() == 0; }

size_t LayDriver::pending() const {
  size_t n = queue_.size();
  for (int t = 0; t < kTen; ++t) n += timed_[t].size();
  return n;
}

void LayDriver::flush() {
  queue_.clear();
  for (int t = 0; t < kTen; ++t) timed_[t].clear();
  presenting_ = false;
}

void LayDriver::flush_tenant(int t) {
  if (presenting_ && source_ == t) {
    timed_[t].erase(timed_[t].begin() + 1, timed_[t].end());
  } else {
    timed_[t].clear();
  }
}

const LayVector* LayDriver::front() const {
  if (source_ < 0) return &queue_.front();
  return &timed_[source_].front().v;
}

void LayDriver::drive() {
  Vmtr_top* dut = env_.dut;
  if (!presenting_ && !queue_.empty() && (gap_prob <= 0.0 || env_.uniform() >= gap_prob)) {
    presenting_ = true;
    source_ = -1;
  }
  for (int k = 0; k < kTen && !presenting_; ++k) {
    int t = (next_tenant_ + k) % kTen;
    if (!timed_[t].empty() && timed_[t].front().cycle <= env_.cycle()) {
      presenting_ = true;
      source_ = t;
      next_tenant_ = (t + 1) % kTen;
    }
  }
  if (!presenting_) {
    dut->lay_s_tvalid = 0;
    for (int w = 0; w < kBeatWords; ++w) dut->lay_s_tdata[w] = uint32_t(env_.rng());
    dut->lay_s_tlast = env_.rng() & 1;
    dut->lay_s_tid = env_.rng() & 3;
    return;
  }
  const LayVector& v = *front();
  for (int l = 0; l < kLay; ++l) dut->lay_s_tdata[l] = pack(v.lay[l]);
  dut->lay_s_tvalid = 1;
  dut->lay_s_tlast = v.last;
  dut->lay_s_tid = v.tenant & 3;
  dut->lay_s_tuser = uint16_t(ul_tuser(v.slot, v.sos, v.symbol));
}

void LayDriver::sample() {
  fired_ = false;
  if (!env_.in_reset() && !env_.dut->lay_s_tready) env_.fail("lay_s_tready low out of reset");
  if (presenting_ && env_.dut->lay_s_tready) {
    fired_ = true;
    ++sent;
    env_.progress();
    if (on_accept) on_accept(*front(), env_.cycle());
  }
}

void LayDriver::after_edge() {
  if (fired_) {
    if (source_ < 0)
      queue_.pop_front();
    else
      timed_[source_].pop_front();
    presenting_ = false;
  }
}

// APB
void ApbDriver::start(bool write, uint32_t addr, uint32_t data) {
  if (phase_ != kIdle) env_.fail("APB access started while another is in progress");
  write_ = write;
  addr_ = addr;
  data_ = data;
  phase_ = kSetup;
  done_ = false;
  result_ = ApbResult();
}

void ApbDriver::drive() {
  Vmtr_top* dut = env_.dut;
  if (phase_ == kIdle) {
    dut->psel = 0;
    dut->penable = 0;
    dut->pwrite = env_.rng() & 1;
    dut->paddr = uint16_t(env_.rng());
    dut->pwdata = uint32_t(env_.rng());
    return;
  }
  dut->psel = 1;
  dut->penable = phase_ == kAccess;
  dut->pwrite = write_;
  dut->paddr = uint16_t(addr_);
  dut->pwdata = write_ ? data_ : uint32_t(env_.rng());
}

void ApbDriver::sample() {
  Vmtr_top* dut = env_.dut;
  complete_now_ = false;
  if (env_.in_reset() && env_.cycle() > 0) {
    if (dut->pready) env_.fail("pready high in reset");
    if (dut->prdata) env_.fail("prdata non-zero in reset");
  }
  if (phase_ == kAccess) {
    ++result_.access_cycles;
    if (dut->pready) {
      complete_now_ = true;
      result_.rdata = dut->prdata;
      result_.slverr = dut->pslverr;
      result_.done_cycle = env_.cycle();
    }
  }
}

void ApbDriver::after_edge() {
  if (phase_ == kSetup) {
    phase_ = kAccess;
  } else if (complete_now_) {
    phase_ = kIdle;
    done_ = true;
  }
}

// LLR DOWNSTREAM
void LlrSink::link_reset() {
  for (int t = 0; t < kTen; ++t) {
    outstanding_[t] = 0;
    to_grant_[t] = buffer_beats[t];
    returns_[t].clear();
    next_credit_[t] = 0;
    open_valid_[t] = false;
    open_[t] = LlrPacket();
  }
  prev_stalled_ = false;
}

void LlrSink::drive() {
  Vmtr_top* dut = env_.dut;
  ready_ = !(stall_prob > 0.0 && env_.uniform() < stall_prob);
  dut->llr_m_tready = ready_;
  credit_out_ = 0;
  if (!env_.in_reset()) {
    for (int t = 0; t < kTen; ++t) {
      if (hold_credits[t]) continue;
      while (!returns_[t].empty() && returns_[t].front() <= env_.cycle()) {
        returns_[t].pop_front();
        ++to_grant_[t];
      }
      if (to_grant_[t] > 0 && env_.cycle() >= next_credit_[t]) credit_out_ |= 1u << t;
    }
  }
  dut->llr_credit = credit_out_;
}

void LlrSink::sample() {
  Vmtr_top* dut = env_.dut;
  bool valid = dut->llr_m_tvalid;
  if (env_.in_reset()) {
    if (valid && env_.cycle() > 0) env_.fail("llr_m_tvalid high in reset");
    prev_stalled_ = false;
    return;
  }
  LlrBeat beat;
  for (int w = 0; w < kBeatWords; ++w) beat.data[w] = dut->llr_m_tdata[w];
  beat.last = dut->llr_m_tlast;
  beat.dest = dut->llr_m_tdest & 3;
  beat.user = dut->llr_m_tuser & 0xF;
  beat.cycle = env_.cycle();

  // Hold rule: a stalled beat stays valid and unchanged.
  if (prev_stalled_) {
    if (!valid) {
      env_.fail("llr_m_tvalid withdrawn before the beat transferred");
    } else if (std::memcmp(beat.data, prev_beat_.data, sizeof(beat.data)) != 0 ||
               beat.last != prev_beat_.last || beat.dest != prev_beat_.dest ||
               beat.user != prev_beat_.user) {
      env_.fail("llr_m payload changed while stalled");
    }
  }
  prev_stalled_ = valid && !ready_;
  if (valid) prev_beat_ = beat;
  if (ready_) ++ready_cycles;
  if (valid && !ready_) ++valid_not_ready;

  // The credit of this cycle reaches the counter only after this cycle, so a
  // transferring beat needs one of the credits given before.
  bool fire = valid && ready_;
  if (fire && outstanding_[beat.dest] <= 0) {
    env_.fail("llr_m beat for tenant " + std::to_string(beat.dest) + " sent without a credit");
  }
  for (int t = 0; t < kTen; ++t) {
    if (credit_out_ & (1u << t)) {
      --to_grant_[t];
      ++outstanding_[t];
      next_credit_[t] = env_.cycle() + uint64_t(credit_period[t]);
    }
  }
  if (!fire) return;

  int t = beat.dest;
  env_.progress();
  ++beats;
  last_beat_cycle = env_.cycle();
  --outstanding_[t];
  returns_[t].push_back(env_.cycle() + return_delay);
  if (!beat.last && beat.user != 0) env_.fail("llr_m_tuser non-zero on a beat without TLAST");
  if (!open_valid_[t]) {
    open_[t] = LlrPacket();
    open_[t].tenant = t;
    open_[t].first_cycle = env_.cycle();
    open_valid_[t] = true;
  }
  open_[t].beats.push_back(beat);
  if (beat.last) {
    open_[t].status = beat.user;
    open_[t].last_cycle = env_.cycle();
    packets[t].push_back(open_[t]);
    open_valid_[t] = false;
  }
}

void LlrSink::after_edge() {}

// DL DOWNSTREAM
void DlSink::link_reset() {
  for (int l = 0; l < kLanes; ++l) {
    count_[l] = 0;
    stalled_[l] = false;
  }
  for (int t = 0; t < kTen; ++t) {
    open_valid_[t] = false;
    open_[t] = DlRxPacket();
  }
}

void DlSink::drive() {
  ready_ = 0;
  for (int l = 0; l < kLanes; ++l) {
    bool low = hold || (stall_prob > 0.0 && env_.uniform() < stall_prob);
    if (!low) ready_ |= 1u << l;
  }
  env_.dut->dl_ant_m_tready = ready_;
}

void DlSink::sample() {
  Vmtr_top* dut = env_.dut;
  if (env_.in_reset()) {
    for (int l = 0; l < kLanes; ++l) stalled_[l] = false;
    return;
  }
  uint64_t low = count_[0];
  for (int l = 1; l < kLanes; ++l) low = std::min(low, count_[l]);
  for (int l = 0; l < kLanes; ++l) {
    const bool valid = (dut->dl_ant_m_tvalid >> l) & 1;
    const bool ready = (ready_ >> l) & 1;
    Lane now;
    for (int w = 0; w < kLaneWords; ++w) now.data[w] = dut->dl_ant_m_tdata[l * kLaneWords + w];
    now.last = (dut->dl_ant_m_tlast >> l) & 1;
    now.tid = int((dut->dl_ant_m_tid >> (2 * l)) & 3);
    now.user = int((dut->dl_ant_m_tuser >> (12 * l)) & 0xFFF);
    const std::string lane = "dl_ant_m lane " + std::to_string(l);

    // Hold rule per lane
    if (stalled_[l]) {
      if (!valid) {
        env_.fail(lane + ": TVALID withdrawn before the beat transferred");
      } else if (std::memcmp(now.data, prev_[l].data, sizeof(now.data)) != 0 || now.last != prev_[l].last ||
                 now.tid != prev_[l].tid || now.user != prev_[l].user) {
        env_.fail(lane + ": payload changed while TREADY was low");
      }
    }
    stalled_[l] = valid && !ready;
    if (valid) prev_[l] = now;
    if (!valid) continue;
    if (!ready) ++lane_waits;

    // A lane presents entry n only once every lane has taken entry n - 1.
    if (count_[l] != low) {
      env_.fail(lane + ": next entry presented before every lane took the current one");
      continue;
    }
    if (!ready) continue;
    part_[l] = now;
    ++count_[l];
    env_.progress();
  }

  uint64_t done = count_[0];
  for (int l = 1; l < kLanes; ++l) done = std::min(done, count_[l]);
  if (done == low) return;

  // Entry complete on all lanes
  DlRxBeat beat;
  for (int l = 0; l < kLanes; ++l) {
    std::memcpy(beat.ant + l * kLaneAnt, part_[l].data, sizeof(part_[l].data));
    if (part_[l].tid != part_[0].tid || part_[l].user != part_[0].user || part_[l].last != part_[0].last) {
      env_.fail("dl_ant_m lanes 0 and " + std::to_string(l) + " differ in TID, TUSER or TLAST");
    }
  }
  beat.last = part_[0].last;
  beat.tid = part_[0].tid;
  beat.user = part_[0].user;
  beat.cycle = env_.cycle();
  ++entries;
  last_entry_cycle = env_.cycle();
  const int t = beat.tid;
  ++tenant_entries[t];
  if (!open_valid_[t]) {
    open_[t] = DlRxPacket();
    open_[t].tenant = t;
    open_[t].first_cycle = env_.cycle();
    open_valid_[t] = true;
  } else if (open_[t].beats.back().user != beat.user) {
    env_.fail("dl_ant_m tenant " + std::to_string(t) + ": TUSER changed inside a packet");
  }
  open_[t].beats.push_back(beat);
  if (beat.last) {
    open_[t].last_cycle = env_.cycle();
    packets[t].push_back(open_[t]);
    open_valid_[t] = false;
  }
}

// ENVIRONMENT
Env::Env(int argc, char** argv, const std::string& test, uint64_t seed_value)
    : rng(seed_value), ant(*this), est(*this), lay(*this), apb_drv(*this), sink(*this), dl(*this),
      test_name(test), seed(seed_value) {
  ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  dut = new Vmtr_top{ctx};
  dut->clk = 0;
  // Power-on: rst_n falls at time zero, so every asynchronous reset applies before the first edge.
  dut->rst_n = 1;
  dut->eval();
  dut->rst_n = 0;
  dut->sym_stb = 0;
  dut->slot_stb = 0;
  dut->ul_ant_s_tvalid = 0;
  dut->est_s_tvalid = 0;
  dut->lay_s_tvalid = 0;
  dut->dl_ant_m_tready = 0xF;
  dut->llr_m_tready = 0;
  dut->llr_credit = 0;
  dut->psel = 0;
  dut->penable = 0;
  dut->eval();
}

Env::~Env() {
  dut->final();
  delete dut;
  delete ctx;
}

void Env::strobes_on(bool on) {
  strobes_on_ = on;
  next_sym_stb_ = cycle_ + 16;
}

void Env::drive_strobes() {
  dut->sym_stb = 0;
  dut->slot_stb = 0;
  if (!strobes_on_) return;
  // No strobe reaches a block in reset, so hold the schedule until it runs.
  if (in_reset() || cycle_ < run_from_ + 8) {
    if (next_sym_stb_ <= cycle_) next_sym_stb_ = cycle_ + 1;
    return;
  }
  if (cycle_ >= next_sym_stb_) {
    bool slot_start = symbol_ < 0 || symbol_ == kSymsPerSlot - 1;
    dut->sym_stb = 1;
    dut->slot_stb = slot_start;
  }
}

void Env::check_reset_outputs() {
  // Before the first edge a flop that powered up with its reset net already low
  // has seen no reset edge in simulation, so the check starts at the first edge.
  if (!in_reset() || cycle_ == 0) return;
  if (dut->ul_ant_s_tready) fail("ul_ant_s_tready high in reset");
  if (dut->est_s_tready) fail("est_s_tready high in reset");
  if (dut->lay_s_tready) fail("lay_s_tready high in reset");
  if (dut->dl_ant_m_tvalid) fail("dl_ant_m_tvalid high in reset");
  if (dut->irq_tenant || dut->irq_host) fail("interrupt raised in reset");
}

void Env::step(int n) {
  for (int k = 0; k < n; ++k) {
    dut->rst_n = rst_n_;
    drive_strobes();
    ant.drive();
    est.drive();
    lay.drive();
    apb_drv.drive();
    sink.drive();
    dl.drive();
    dut->clk = 0;
    dut->eval();
    ctx->timeInc(1);

    check_reset_outputs();
    ant.sample();
    est.sample();
    lay.sample();
    apb_drv.sample();
    sink.sample();
    dl.sample();
    for (int lane = 0; lane < kLanes; ++lane) {
      if (((dut->dl_ant_m_tvalid >> lane) & 1) && ((dut->dl_ant_m_tready >> lane) & 1)) ++dl_beats;
    }
    bool strobe = dut->sym_stb;
    bool slot_strobe = dut->slot_stb;

    dut->clk = 1;
    dut->eval();
    ctx->timeInc(1);

    if (strobe) {
      if (slot_strobe) {
        slot_ = (slot_ + 1) & 0xFF;
        symbol_ = 0;
      } else {
        ++symbol_;
      }
      last_sym_stb_ = cycle_;
      ++strobe_count_;
      next_sym_stb_ = cycle_ + sym_cycles_;
      if (on_strobe) on_strobe(slot_, symbol_, cycle_);
    }
    ant.after_edge();
    est.after_edge();
    lay.after_edge();
    apb_drv.after_edge();
    sink.after_edge();
    ++cycle_;

    if (ctx->gotError()) {
      fail("assertion failed in the design");
      ctx->gotError(false);
    }
    if (expecting && cycle_ - last_progress_ > watchdog_cycles) {
      if (expecting()) {
        fail("watchdog: no progress for " + std::to_string(watchdog_cycles) + " cycles");
        std::exit(finish());
      }
      last_progress_ = cycle_;
    }
    if (fail_count_ > max_failures) std::exit(finish());
  }
}

bool Env::wait_until(const std::function<bool()>& pred, uint64_t max_cycles, const char* what) {
  uint64_t end = cycle_ + max_cycles;
  while (!pred()) {
    if (cycle_ >= end) {
      fail(std::string("timeout waiting for ") + what);
      return false;
    }
    if (fail_count_ > max_failures) return false;
    step();
  }
  return true;
}

void Env::assert_reset(int cycles) {
  rst_n_ = false;
  run_from_ = ~0ull;
  ant.flush();
  est.flush();
  lay.flush();
  apb_drv.abandon();
  sink.link_reset();
  dl.link_reset();
  // The block's strobe counters restart, so the next strobe starts slot 0.
  slot_ = -1;
  symbol_ = -1;
  // rst_n is asynchronous: drop it now, between edges.
  dut->rst_n = 0;
  dut->eval();
  step(cycles);
  release_reset();
}

void Env::release_reset() {
  rst_n_ = true;
  // Two synchronizer cycles after the cycle that first samples rst_n high.
  run_from_ = cycle_ + 2;
}

void Env::advance_to(int slot_value, int symbol_value, int spacing) {
  int guard = 0;
  while (!(slot_ == slot_value && symbol_ == symbol_value) && guard++ < 4 * 256 * kSymsPerSlot) {
    if (next_sym_stb_ > cycle_ + spacing) strobe_in(spacing);
    uint64_t count = strobe_count_;
    while (strobe_count_ == count && fail_count_ <= max_failures) step();
    if (fail_count_ > max_failures) return;
  }
}

bool Env::wait_slot_start(int slot, uint64_t max_cycles) {
  return wait_symbol(slot, 0, max_cycles);
}

bool Env::wait_symbol(int slot_value, int symbol_value, uint64_t max_cycles) {
  uint64_t start_count = strobe_count_;
  return wait_until(
      [&] { return strobe_count_ != start_count && slot_ == slot_value && symbol_ == symbol_value; },
      max_cycles, "symbol strobe");
}

ApbResult Env::apb(bool write_access, uint32_t addr, uint32_t data) {
  apb_drv.start(write_access, addr, data);
  wait_until([&] { return apb_drv.done(); }, 100000, "APB completion");
  ApbResult r = apb_drv.result();
  apb_drv.abandon();
  return r;
}

void Env::write(uint32_t addr, uint32_t data) {
  ApbResult r = apb(true, addr, data);
  if (r.slverr) {
    char buf[96];
    std::snprintf(buf, sizeof(buf), "pslverr on write 0x%04x = 0x%08x", addr, data);
    fail(buf);
  }
}

uint32_t Env::read(uint32_t addr) {
  ApbResult r = apb(false, addr, 0);
  if (r.slverr) {
    char buf[64];
    std::snprintf(buf, sizeof(buf), "pslverr on read 0x%04x", addr);
    fail(buf);
  }
  return r.rdata;
}

int Env::plusarg(const char* name, int fallback) const {
  const std::string prefix = std::string(name) + "=";
  const char* arg = ctx->commandArgsPlusMatch(prefix.c_str());
  if (arg == nullptr || arg[0] == '\0') return fallback;
  return std::atoi(arg + prefix.size() + 1);
}

void Env::fail(const std::string& msg) {
  ++fail_count_;
  if (fail_count_ <= max_failures) std::printf("[%8llu] error: %s\n", (unsigned long long)cycle_, msg.c_str());
  if (!failed_) first_fail_ = msg;
  failed_ = true;
}

void Env::fatal(const std::string& msg) {
  fail(msg);
  std::fflush(stdout);
  std::exit(finish());
}

void Env::note(const std::string& msg) {
  std::printf("[%8llu] %s\n", (unsigned long long)cycle_, msg.c_str());
}

int Env::finish() {
  if (failed_) {
    std::printf("FAIL %s: %s (seed %llu)\n", test_name.c_str(), first_fail_.c_str(),
                (unsigned long long)seed);
    return 1;
  }
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}

}  // namespace tb
