// Register-block testbench: drives APB through the software register header.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "Vmtr_csr.h"
#include "verilated.h"
#include "../../../sw/mtr_regs.h"
#include "../../model/mtr_model.h"

#ifndef PARAM_ANT
#define PARAM_ANT 64
#endif
#ifndef PARAM_LAY
#define PARAM_LAY 16
#endif
static const int TEN = 4;
static const int CMEM_DEPTH = 8 * PARAM_ANT * PARAM_LAY;

static Vmtr_csr* dut;
static uint64_t cycle_count = 0;
static int failures = 0;
static const uint64_t WATCHDOG = 200000;

// scheduler stand-in
static int push_delay = -1;
static uint32_t push_err_code = 0;
static std::vector<uint32_t> pushed;
static int pop_pulses[TEN];
static int rst_pulses[TEN];
static int last_waits = 0;  // access cycles before the one with pready
static uint64_t last_pready = 0;  // cycle of the last pready

// SOFT RESET MODEL
// A TEN_RST write starts the 16-cycle reset of each tenant whose bit is one and who is not in reset
// in the access cycle, the cycle before pready. The pulse and the reset start in the pready cycle.
// A TEN_RST read returns the tenants in reset in its access cycle.
static const int RST_CYCLES = 16;
static const uint32_t TEN_MASK = (1u << TEN) - 1;
static int rst_timer[TEN];
static uint32_t rst_in_before = 0;                // tenants in reset in the cycle before
static uint32_t rst_next_seen = 0, in_rst_next_seen = 0;  // the _next outputs of the cycle before
static bool rst_next_valid = false;
static uint64_t rst_start[TEN];                   // pready cycle of the last reset started
static int rst_next_checks = 0;

// mtr_dlout read port stand-in, answers with a word that names the request
static int dl_reads = 0;
static uint32_t dl_word(uint32_t tenant, uint32_t sel, uint32_t ant) {
  return 0xD0000000u | (sel << 20) | (tenant << 16) | ant;
}

static void check(bool ok, const std::string& what) {
  if (!ok) {
    printf("FAIL %s (cycle %llu)\n", what.c_str(), (unsigned long long)cycle_count);
    failures++;
  }
}

// Verilator packs a bus of up to 64 bits as a plain integer and wider ones as word arrays.
static uint32_t* words(uint32_t& sig) { return &sig; }
static uint32_t* words(uint64_t& sig) { return reinterpret_cast<uint32_t*>(&sig); }
template <std::size_t N>
static uint32_t* words(VlWide<N>& sig) { return &sig[0]; }

template <typename T>
static uint32_t bits(const T& sig, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t word = sig[b / 32];
    value |= ((word >> (b % 32)) & 1u) << i;
  }
  return value;
}
static uint32_t bits64(uint64_t sig, int lsb, int width) {
  return (uint32_t)((sig >> lsb) & ((width == 32) ? 0xFFFFFFFFull : ((1ull << width) - 1)));
}

// One cycle of the soft reset model, with the DUT showing the cycle before its clock edge.
static void soft_reset_model() {
  if (!dut->rst_n) {
    for (int t = 0; t < TEN; t++) rst_timer[t] = 0;
    rst_in_before = 0;
    rst_next_valid = false;
    return;
  }
  const bool ten_rst_word = dut->psel && dut->penable && dut->pready && (dut->paddr >> 12) == 0 &&
                            ((dut->paddr >> 2) & 0x3FF) == (MTR_TEN_RST >> 2);
  uint32_t pulse = 0;
  if (ten_rst_word && dut->pwrite) pulse = dut->pwdata & TEN_MASK & ~rst_in_before;
  if (ten_rst_word && !dut->pwrite) check((dut->prdata & TEN_MASK) == rst_in_before, "TEN_RST read against the model");
  uint32_t in_rst = 0;
  for (int t = 0; t < TEN; t++) {
    if ((pulse >> t) & 1) {
      rst_timer[t] = RST_CYCLES;
      rst_start[t] = cycle_count;
    } else if (rst_timer[t] > 0) {
      rst_timer[t]--;
    }
    if (rst_timer[t] > 0) in_rst |= 1u << t;
  }
  check(dut->csr_ten_rst == pulse, "csr_ten_rst against the model");
  check(dut->csr_ten_in_rst == in_rst, "csr_ten_in_rst against the model");
  if (rst_next_valid) {
    check(rst_next_seen == pulse, "csr_ten_rst_next against the next cycle's pulse");
    check(in_rst_next_seen == in_rst, "csr_ten_in_rst_next against the next cycle's reset");
    rst_next_checks++;
  }
  rst_in_before = in_rst;
}

static void tick() {
  dut->clk = 0;
  dut->eval();
  soft_reset_model();
  rst_next_seen = dut->csr_ten_rst_next;
  in_rst_next_seen = dut->csr_ten_in_rst_next;
  rst_next_valid = dut->rst_n;
  // scheduler stand-in answers a push after a few cycles
  dut->sch_csr_push_done = 0;
  if (dut->csr_sch_push_valid) {
    pushed.clear();
    for (int w = 0; w < 3; w++) pushed.push_back(dut->csr_sch_push_desc[w]);
    push_delay = 3;
  } else if (push_delay > 0) {
    push_delay--;
    if (push_delay == 0) {
      dut->sch_csr_push_done = 1;
      dut->sch_csr_push_err = push_err_code;
      push_delay = -1;
    }
  }
  for (int t = 0; t < TEN; t++) {
    if ((dut->csr_sch_cq_pop >> t) & 1) pop_pulses[t]++;
    if ((dut->csr_ten_rst >> t) & 1) rst_pulses[t]++;
  }
  dut->eval();
  const bool dl_req = dut->csr_dlo_rd_valid;
  const uint32_t dl_data = dl_word(dut->csr_dlo_rd_tenant, dut->csr_dlo_rd_sel, dut->csr_dlo_rd_ant);
  dut->clk = 1;
  dut->eval();
  if (dl_req) {
    dut->dlo_csr_rd_data = dl_data;
    dl_reads++;
    dut->eval();
  }
  cycle_count++;
  if (cycle_count > WATCHDOG) {
    printf("FAIL watchdog expired\n");
    exit(1);
  }
}

static uint32_t apb(bool write, uint32_t addr, uint32_t data, bool* err) {
  dut->psel = 1;
  dut->penable = 0;
  dut->pwrite = write;
  dut->paddr = addr;
  dut->pwdata = data;
  tick();
  dut->penable = 1;
  int waits = 0;
  for (;;) {
    dut->clk = 0;
    dut->eval();
    if (dut->pready) break;
    tick();
    if (++waits > 200) {
      printf("FAIL apb access 0x%04x never completed\n", addr);
      exit(1);
    }
  }
  last_waits = waits;
  last_pready = cycle_count;
  uint32_t rdata = dut->prdata;
  if (err) *err = dut->pslverr;
  tick();
  dut->psel = 0;
  dut->penable = 0;
  tick();
  return rdata;
}
static uint32_t rd(uint32_t addr) {
  bool err = false;
  uint32_t v = apb(false, addr, 0, &err);
  check(!err, "read raised pslverr");
  return v;
}
static bool wr(uint32_t addr, uint32_t data) {
  bool err = false;
  apb(true, addr, data, &err);
  return err;
}

// An access of one wait state whose pready falls in the given cycle.
static uint32_t apb_at(uint64_t pready_cycle, bool write, uint32_t addr, uint32_t data) {
  while (cycle_count + 2 < pready_cycle) tick();
  bool err = false;
  const uint32_t rdata = apb(write, addr, data, &err);
  check(!err && last_pready == pready_cycle, "access placed on its cycle");
  return rdata;
}

static void clear_events() {
  dut->ev_valid = 0;
  dut->sch_csr_cnt_admit = 0;
  dut->sch_csr_cnt_done = 0;
  dut->io_csr_cnt_drop = 0;
  dut->io_csr_cnt_lay_drop = 0;
  dut->gr_csr_cnt_est_drop = 0;
  dut->ldl_csr_cnt_floor = 0;
  dut->io_csr_host_lockstep = 0;
  dut->gr_csr_rank_valid = 0;
  dut->cm_csr_cnt_rdfault = 0;
  dut->cm_csr_cnt_wrfault = 0;
  dut->adm_csr_cnt_iter = 0;
  dut->flt_csr_auto_valid = 0;
  dut->dlo_csr_report = 0;
  dut->dlo_csr_clip = 0;
}

static void set_event(int source, int tenant, int src, int code, int tag, int info) {
  dut->ev_valid |= 1u << source;
  dut->ev_tenant = (dut->ev_tenant & ~(3u << (2 * source))) | ((uint32_t)tenant << (2 * source));
  dut->ev_src = (dut->ev_src & ~(0xFull << (4 * source))) | ((uint64_t)src << (4 * source));
  dut->ev_code = (dut->ev_code & ~(0xFull << (4 * source))) | ((uint64_t)code << (4 * source));
  dut->ev_tag = (dut->ev_tag & ~(0xFFull << (8 * source))) | ((uint64_t)tag << (8 * source));
  int bit = 16 * source;
  for (int i = 0; i < 16; i++) {
    uint32_t& word = dut->ev_info[(bit + i) / 32];
    uint32_t mask = 1u << ((bit + i) % 32);
    word = (info >> i) & 1 ? (word | mask) : (word & ~mask);
  }
}

// HOST PAGE MODEL
// Constants of the scheduling section of the specification at this build size.
static const int SPAN = (PARAM_ANT == 64) ? 39 : 14;
static const int TILES = PARAM_ANT / PARAM_LAY;
static const int TILE_MAX = 8 * std::max(48 / TILES, 12);  // K max(v / TILES, TILE_RT) of a full batch
static const int BATCH_HOLD = (SPAN > 48) ? SPAN : 48;
static const int C_MAX = BATCH_HOLD + TILE_MAX;
static const int RING_FIX = 4 * 48;
static const int RING_HOLD = 2 * BATCH_HOLD;
static const int QSHIFT = 5;
static const int EGR_DEPTH = 4096;
static const int CMEM_FIELD = 2 * CMEM_DEPTH - 1;  // CMEM_BASE and CMEM_LIMIT bits
static const int CHECK_WAITS = 7;                   // wait states of a checked host write
static const mtr::Sizes SIZES{PARAM_ANT, PARAM_LAY, TEN};

struct TenantHost {
  uint32_t cmem_base, cmem_limit, aing_base, aing_size, ling_base, ling_size, egr_base, egr_size, rsv, fbud,
      rate;
};

struct HostModel {
  uint32_t en = 0;
  uint32_t live = 0;
  uint32_t busy = 0;  // egress not yet empty, enters the egress overlap and its lock only
  uint32_t sym = MTR_SYM_CYCLES_RESET;
  TenantHost reg[TEN] = {};

  int64_t quantum(int t) const {
    const int64_t q = reg[t].rsv >> QSHIFT;
    return q < 1 ? 1 : q;
  }
  // Ring window of tenant t in array cycles, beside the tenants counted in the mask.
  int64_t window(int t, uint32_t counted) const {
    int64_t n = 0, sq = 0;
    for (int u = 0; u < TEN; u++) {
      if ((counted >> u) & 1) {
        n++;
        sq += quantum(u);
      }
    }
    return RING_HOLD + 2 * (n - 1) * TILE_MAX + 2 * (sq - quantum(t)) + (n - 1) * (C_MAX - 1);
  }
  // Smallest AING_SIZE and LING_SIZE that the ring check takes for tenant t with the mask enabled.
  uint32_t ring_min(int t, uint32_t mask) const {
    const int64_t need = (int64_t)reg[t].rate * window(t, mask | live);
    return (uint32_t)(RING_FIX + (need + 255) / 256);
  }
  static bool overlap(int64_t base_a, int64_t size_a, int64_t base_b, int64_t size_b) {
    return std::max(base_a, base_b) < std::min(base_a + size_a, base_b + size_b);
  }
  bool accepts(uint32_t mask, uint32_t sym_value) const {
    const uint32_t counted = mask | live;
    int64_t rsv_sum = 0, sq = 0;
    for (int u = 0; u < TEN; u++) {
      if ((counted >> u) & 1) {
        rsv_sum += reg[u].rsv;
        sq += quantum(u);
      }
    }
    if (rsv_sum > sym_value) return false;
    for (int t = 0; t < TEN; t++) {
      if (!((mask >> t) & 1)) continue;
      const TenantHost& a = reg[t];
      if (!(a.cmem_base < a.cmem_limit && a.cmem_limit <= (uint32_t)CMEM_DEPTH)) return false;
      if (a.aing_base + a.aing_size > MTR_AING_DEPTH || a.ling_base + a.ling_size > MTR_LING_DEPTH) return false;
      if (a.egr_base + a.egr_size > (uint32_t)EGR_DEPTH || a.egr_size < 2) return false;
      for (int u = 0; u < TEN; u++) {
        if (u == t) continue;
        const TenantHost& b = reg[u];
        if (((counted >> u) & 1) &&
            (overlap(a.cmem_base, (int64_t)a.cmem_limit - a.cmem_base, b.cmem_base, (int64_t)b.cmem_limit - b.cmem_base) ||
             overlap(a.aing_base, a.aing_size, b.aing_base, b.aing_size) ||
             overlap(a.ling_base, a.ling_size, b.ling_base, b.ling_size))) {
          return false;
        }
        if ((((counted | busy) >> u) & 1) && overlap(a.egr_base, a.egr_size, b.egr_base, b.egr_size)) return false;
      }
      if ((int64_t)a.rate * sq * mtr::share_factor(SIZES, (int)quantum(t)) > 256 * quantum(t)) return false;
      const int64_t need = (int64_t)a.rate * window(t, counted);
      if (256 * ((int64_t)a.aing_size - RING_FIX) < need || 256 * ((int64_t)a.ling_size - RING_FIX) < need) return false;
    }
    return true;
  }
};

static HostModel model;
static int host_checked = 0;  // checked writes seen, and how many were refused
static int host_refused = 0;

static void set_live(uint32_t live) {
  model.live = live;
  dut->sch_csr_live = live;
  tick();
}

// The host page registers the egress state, so it takes effect one cycle after the port.
static void set_busy(uint32_t busy) {
  model.busy = busy;
  dut->io_csr_egr_busy = busy;
  tick();
}

static uint32_t status_word(uint32_t counted, uint32_t busy) { return counted | (busy << 8); }

// A host write goes to the DUT and the model, and pslverr must match the model's verdict. A refusal
// must raise HOST_IRQ_STATUS bit 1 and log one EL_CONFIG entry with the tag of its kind.
static bool host_wr(uint32_t addr, uint32_t value, const std::string& what) {
  bool expect_err = false;
  bool checked = false;
  uint32_t tag = 0;
  if (addr == MTR_TEN_EN) {
    const uint32_t mask = value & ((1u << TEN) - 1);
    tag = mask;
    if (mask & ~model.en) {
      checked = true;
      expect_err = !model.accepts(mask, model.sym);
    }
    if (!expect_err) model.en = mask;
  } else if (addr == MTR_SYM_CYCLES) {
    const uint32_t sym = value & 0xFFFFu;
    checked = true;
    tag = 0xFF;
    expect_err = !model.accepts(model.en, sym);
    if (!expect_err) model.sym = sym;
  } else if (addr >= MTR_HOST_TENANT(0) && addr < MTR_HOST_TENANT(TEN) && ((addr - MTR_HOST_TENANT(0)) % 0x40) <= 0x28) {
    const int t = (int)((addr - MTR_HOST_TENANT(0)) / 0x40);
    const uint32_t word = (addr - MTR_HOST_TENANT(0)) % 0x40;
    const bool egress_word = word == 0x18 || word == 0x1C || word == 0x28;  // EGR_BASE, EGR_SIZE, RATE
    tag = (uint32_t)t;
    if ((((model.en | model.live) >> t) & 1) || (((model.busy >> t) & 1) && egress_word)) {
      expect_err = true;
    } else {
      TenantHost& r = model.reg[t];
      switch (word) {
        case 0x00: r.cmem_base = value & CMEM_FIELD; break;
        case 0x04: r.cmem_limit = value & CMEM_FIELD; break;
        case 0x08: r.aing_base = value & 0xFFFu; break;
        case 0x0C: r.aing_size = value & 0xFFFu; break;
        case 0x10: r.ling_base = value & 0xFFFu; break;
        case 0x14: r.ling_size = value & 0xFFFu; break;
        case 0x18: r.egr_base = value & 0x1FFFu; break;
        case 0x1C: r.egr_size = value & 0x1FFFu; break;
        case 0x20: r.rsv = value & 0xFFFFu; break;
        case 0x24: r.fbud = value & 0xFFu; break;
        default: r.rate = value & 0xFFu; break;
      }
    }
  }
  const bool err = wr(addr, value);
  check(err == expect_err, what + (expect_err ? ": refused" : ": accepted"));
  if (checked) {
    check(last_waits == CHECK_WAITS, what + ": wait states of a checked write");
    host_checked++;
    host_refused += expect_err ? 1 : 0;
  }
  if (err) {
    check(rd(MTR_HOST_IRQ_STATUS) & MTR_HOST_IRQ_CONFIG, what + ": host config irq");
    const uint32_t e = rd(MTR_HOST_ERR_LOG);
    check((e & MTR_EL_VALID) && MTR_EL_SRC(e) == MTR_EL_CONFIG && MTR_EL_TAG(e) == tag, what + ": EL_CONFIG entry");
    check((rd(MTR_HOST_ERR_COUNT) & 0x1F) == 0, what + ": one host log entry");
    check(!wr(MTR_HOST_IRQ_STATUS, MTR_HOST_IRQ_CONFIG), what + ": irq clear");
  }
  return err;
}

// Every host register reads as the model holds it.
static void check_host_regs(const std::string& what) {
  bool same = rd(MTR_TEN_EN) == model.en && rd(MTR_SYM_CYCLES) == model.sym;
  for (int t = 0; t < TEN; t++) {
    const TenantHost& r = model.reg[t];
    same = same && rd(MTR_CMEM_BASE(t)) == r.cmem_base && rd(MTR_CMEM_LIMIT(t)) == r.cmem_limit &&
           rd(MTR_AING_BASE(t)) == r.aing_base && rd(MTR_AING_SIZE(t)) == r.aing_size &&
           rd(MTR_LING_BASE(t)) == r.ling_base && rd(MTR_LING_SIZE(t)) == r.ling_size &&
           rd(MTR_EGR_BASE(t)) == r.egr_base && rd(MTR_EGR_SIZE(t)) == r.egr_size && rd(MTR_RSV(t)) == r.rsv &&
           rd(MTR_FBUD(t)) == r.fbud && rd(MTR_RATE(t)) == r.rate;
  }
  check(same, what + ": host registers as the model holds them");
  check(dut->csr_ten_en == model.en && dut->csr_host_sym_cycles == model.sym, what + ": enable and symbol buses");
  check(rd(MTR_TEN_STATUS) == status_word(model.en | model.live, model.busy), what + ": TEN_STATUS");
}

static void setup_tenant(int t, uint32_t cbase, uint32_t climit, uint32_t abase, uint32_t asize,
                         uint32_t lbase, uint32_t lsize, uint32_t ebase, uint32_t esize, uint32_t rsv) {
  const std::string name = "tenant " + std::to_string(t) + " setup";
  host_wr(MTR_CMEM_BASE(t), cbase, name);
  host_wr(MTR_CMEM_LIMIT(t), climit, name);
  host_wr(MTR_AING_BASE(t), abase, name);
  host_wr(MTR_AING_SIZE(t), asize, name);
  host_wr(MTR_LING_BASE(t), lbase, name);
  host_wr(MTR_LING_SIZE(t), lsize, name);
  host_wr(MTR_EGR_BASE(t), ebase, name);
  host_wr(MTR_EGR_SIZE(t), esize, name);
  host_wr(MTR_RSV(t), rsv, name);
}

// Tenant t in its own quarter of every memory, with rings of the given size.
static void quarter_tenant(int t, uint32_t ring, uint32_t rsv, uint32_t rate) {
  const uint32_t q = CMEM_DEPTH / TEN;
  setup_tenant(t, t * q, (t + 1) * q, t * 512u, ring, t * 512u, ring, t * 1024u, 1024u, rsv);
  host_wr(MTR_RATE(t), rate, "tenant " + std::to_string(t) + " rate");
}

static void host_clear() {
  set_live(0);
  set_busy(0);
  host_wr(MTR_TEN_EN, 0, "disable all");
  host_wr(MTR_SYM_CYCLES, MTR_SYM_CYCLES_RESET, "symbol length");
}

// Partitions, bounds and the lock of an enabled tenant's host block.
static void check_host_partitions() {
  const uint32_t q = CMEM_DEPTH / TEN;
  setup_tenant(0, 0, q, 0, 512, 0, 256, 0, 1024, 5700);
  setup_tenant(1, q, 2 * q, 512, 512, 256, 256, 1024, 1024, 5700);
  check(!host_wr(MTR_TEN_EN, 0x3, "two good tenants"), "two good tenants enabled");
  check(dut->csr_ten_en == 0x3, "csr_ten_en bus");
  check(host_wr(MTR_RSV(1), 100, "host block of an enabled tenant"), "locked host block write refused");
  check(rd(MTR_RSV(1)) == 5700, "refused write leaves the value");

  setup_tenant(2, 2 * q, 3 * q, 800, 512, 512, 512, 2048, 512, 0);
  check(host_wr(MTR_TEN_EN, 0x7, "antenna ring overlapping tenant 1"), "overlapping partition refused");
  check_host_regs("after the overlap");
  host_wr(MTR_AING_BASE(2), 1024, "move tenant 2 ingress");
  host_wr(MTR_RSV(2), 100, "rsv 2");
  check(host_wr(MTR_TEN_EN, 0x7, "reservations over the symbol"), "reservation sum over the symbol refused");
  host_wr(MTR_RSV(2), 0, "rsv 2 zero");

  host_wr(MTR_LING_SIZE(2), RING_FIX - 1, "layer ring below RING_FIX");
  check(host_wr(MTR_TEN_EN, 0x7, "layer ring below RING_FIX at rate zero"), "ring below RING_FIX refused");
  host_wr(MTR_LING_SIZE(2), 512, "layer ring back");
  host_wr(MTR_EGR_SIZE(2), 1, "egress of one beat");
  check(host_wr(MTR_TEN_EN, 0x7, "egress of one beat"), "EGR_SIZE 1 refused");
  host_wr(MTR_EGR_SIZE(2), 2, "egress of two beats");
  host_wr(MTR_CMEM_LIMIT(2), CMEM_DEPTH + 1, "cmem limit past the memory");
  check(host_wr(MTR_TEN_EN, 0x7, "cmem limit past the memory"), "cmem limit past the memory refused");
  host_wr(MTR_CMEM_LIMIT(2), 3 * q, "cmem limit back");

  // layer partitions above the old 512-vector memory
  host_wr(MTR_LING_BASE(2), 0xFFFu, "LING_BASE all ones");
  check(rd(MTR_LING_BASE(2)) == 0xFFFu, "LING_BASE holds 12 bits");
  host_wr(MTR_LING_BASE(2), 0x1FFFu, "LING_BASE past the field");
  check(rd(MTR_LING_BASE(2)) == 0xFFFu, "LING_BASE drops bits above 11");
  host_wr(MTR_LING_BASE(2), MTR_LING_DEPTH - 512 + 1, "layer partition one past the memory");
  check(host_wr(MTR_TEN_EN, 0x7, "layer partition past the memory"), "partition past the memory refused");
  host_wr(MTR_LING_BASE(2), MTR_LING_DEPTH - 512, "layer partition at the top of the memory");
  check(!host_wr(MTR_TEN_EN, 0x7, "third tenant"), "third tenant enabled");
  check(rd(MTR_TEN_EN) == 0x7, "TEN_EN with the third tenant");
  check((rd(MTR_HOST_ERR_COUNT) & 0x1F) == 0, "accepted enable logs nothing");
  check(bits64(dut->csr_host_ling_base, 24, 12) == MTR_LING_DEPTH - 512, "csr_host_ling_base bus");
  check(bits64(dut->csr_host_ling_size, 24, 12) == 512, "csr_host_ling_size bus");
  check(!host_wr(MTR_TEN_EN, 0x3, "clear a bit"), "clearing a bit is never refused");
  check(last_waits == 1, "a write that only clears enables takes one wait state");
}

// Share check beside an ADMM carrier at RSV 5,800 and RATE 100: an MMSE carrier at RATE 100
// needs Q >= 117, so RSV 3,400 (Q 106) and 3,743 (Q 116) are refused and 3,744 is taken.
static void check_share_rule() {
  host_clear();
  const uint32_t q = CMEM_DEPTH / TEN;
  setup_tenant(0, 0, q, 0, 1024, 0, 1024, 0, 1024, 5800);
  host_wr(MTR_RATE(0), 100, "ADMM carrier rate");
  setup_tenant(1, q, 2 * q, 1024, 1024, 1024, 1024, 1024, 1024, 3400);
  host_wr(MTR_RATE(1), 100, "MMSE carrier rate");
  check(model.ring_min(0, 0x3) <= 1024 && model.ring_min(1, 0x3) <= 1024, "rings of the share case are big enough");
  check(!host_wr(MTR_TEN_EN, 0x1, "ADMM carrier"), "ADMM carrier at RSV 5,800 enabled");
  check(host_wr(MTR_TEN_EN, 0x3, "MMSE carrier at RSV 3,400"), "MMSE carrier at RSV 3,400 refused");
  check_host_regs("after the RSV 3,400 refusal");
  host_wr(MTR_RSV(1), 3743, "MMSE carrier at RSV 3,743");
  check(host_wr(MTR_TEN_EN, 0x3, "MMSE carrier at RSV 3,743"), "MMSE carrier at RSV 3,743 refused");
  host_wr(MTR_RSV(1), 3744, "MMSE carrier at RSV 3,744");
  check(!host_wr(MTR_TEN_EN, 0x3, "MMSE carrier at RSV 3,744"), "MMSE carrier at RSV 3,744 accepted");
}

// Share check of a short quantum (2 Q_T < BATCH_HOLD), taken at twice the tenant's rate. The cases
// come in pairs on either side of a bound: the rate of a short quantum, the quantum at a fixed rate,
// the rate of the next quantum up and a rate at which 2 RATE SQ equals 256 Q. The verdicts come from
// the model's host check, and the rings have the model's smallest size, so only the share check
// can refuse.
struct ShareCase {
  const char* what;
  uint32_t rsv[TEN];
  uint32_t rate[TEN];
};

static void check_short_quantum() {
  const ShareCase cases[] = {
      {"Q 23 at RATE 21", {1472, 1184, 992, 736}, {30, 30, 30, 21}},
      {"Q 23 at RATE 22", {1472, 1184, 992, 736}, {30, 30, 30, 22}},
      {"RSV 768 (Q 24) at RATE 22", {1472, 1184, 992, 768}, {30, 30, 30, 22}},
      {"RSV 767 (Q 23) at RATE 22", {1472, 1184, 992, 767}, {30, 30, 30, 22}},
      {"Q 24 at RATE 44", {1472, 1184, 992, 768}, {30, 30, 30, 44}},
      {"Q 24 at RATE 45", {1472, 1184, 992, 768}, {30, 30, 30, 45}},
      {"Q 23 at RATE 23, 2 RATE SQ = 256 Q", {1472, 1152, 736, 736}, {30, 30, 10, 23}},
      {"Q 23 at RATE 24", {1472, 1152, 736, 736}, {30, 30, 10, 24}},
  };
  const int count = sizeof cases / sizeof cases[0];
  const uint32_t cmem = CMEM_DEPTH / TEN;
  bool verdict[count];
  for (int c = 0; c < count; c++) {
    const ShareCase& k = cases[c];
    host_clear();
    std::vector<mtr::HostTenant> after(TEN);
    std::vector<int> quanta;
    int sum_q = 0;
    for (int t = 0; t < TEN; t++) {
      quanta.push_back(mtr::turn_quantum((int)k.rsv[t]));
      sum_q += quanta.back();
    }
    uint32_t base = 0;
    for (int t = 0; t < TEN; t++) {
      const uint32_t ring = (uint32_t)mtr::ring_need(SIZES, (int)k.rate[t], quanta[t], sum_q, TEN);
      mtr::HostTenant& h = after[t];
      h.enabled = true;
      h.rsv = (int)k.rsv[t];
      h.rate = (int)k.rate[t];
      h.aing_base = h.ling_base = (int)base;
      h.aing_size = h.ling_size = (int)ring;
      h.egr_base = t * 1024;
      h.egr_size = 1024;
      h.cmem_base = (int)(t * cmem);
      h.cmem_limit = (int)((t + 1) * cmem);
      setup_tenant(t, t * cmem, (t + 1) * cmem, base, ring, base, ring, t * 1024u, 1024u, k.rsv[t]);
      host_wr(MTR_RATE(t), k.rate[t], std::string(k.what) + ": rate");
      base += ring;
    }
    check(base <= MTR_AING_DEPTH, std::string(k.what) + ": rings fit the memory");
    const mtr::HostVerdict v = mtr::host_check(SIZES, after, MTR_SYM_CYCLES_RESET);
    verdict[c] = v.ok;
    check(v.ok || v.why.find("share check") != std::string::npos, std::string(k.what) + ": refused only by the share check");
    const bool refused = host_wr(MTR_TEN_EN, (1u << TEN) - 1, k.what);
    check(refused == !v.ok, std::string(k.what) + (v.ok ? ": accepted as the model" : ": refused as the model"));
    printf("short quantum: %s, SQ %d, %s\n", k.what, sum_q, v.ok ? "accepted" : v.why.c_str());
  }
  for (int c = 0; c + 1 < count; c += 2) {
    check(verdict[c] && !verdict[c + 1], std::string(cases[c].what) + " and " + cases[c + 1].what + " straddle the bound");
  }
}

// A new tenant whose own settings pass, but whose quantum widens the ring window of a tenant
// enabled before it, is refused and changes nothing.
static void check_enable_breaks_earlier() {
  host_clear();
  const uint32_t q = CMEM_DEPTH / TEN;
  model.reg[0].rate = 100;
  model.reg[0].rsv = 5700;
  const uint32_t alone = model.ring_min(0, 0x1);
  setup_tenant(0, 0, q, 0, alone, 0, alone, 0, 1024, 5700);
  host_wr(MTR_RATE(0), 100, "tenant 0 rate");
  setup_tenant(1, q, 2 * q, 1024, 512, 1024, 512, 1024, 1024, 2000);
  host_wr(MTR_RATE(1), 0, "tenant 1 rate");
  check(!host_wr(MTR_TEN_EN, 0x1, "tenant 0 with rings for itself alone"), "tenant 0 enabled alone");
  check(model.accepts(0x2, model.sym), "tenant 1 alone passes every check");
  check(host_wr(MTR_TEN_EN, 0x3, "tenant 1 beside tenant 0"), "enable that breaks tenant 0 refused");
  check_host_regs("after the enable that breaks tenant 0");
  check(dut->csr_ten_en == 0x1, "tenant 0 stays enabled alone");
  host_wr(MTR_TEN_EN, 0, "disable tenant 0");
  host_wr(MTR_AING_SIZE(0), model.ring_min(0, 0x3), "antenna ring for two tenants");
  host_wr(MTR_LING_SIZE(0), model.ring_min(0, 0x3), "layer ring for two tenants");
  check(!host_wr(MTR_TEN_EN, 0x3, "both with rings for two"), "both enabled with rings for two");
}

// A disabled tenant whose egress still holds beats leaves the counted set at once. Its egress
// partition stays in the egress overlap and its EGR_BASE, EGR_SIZE and RATE stay locked until the
// egress is empty, while its RSV leaves the sum and its other host registers unlock. TEN_STATUS
// shows the counted and busy bits as they stood in the setup cycle of the read.
static void check_egress_busy() {
  host_clear();
  const uint32_t q = CMEM_DEPTH / TEN;
  check(rd(MTR_TEN_STATUS) == 0, "TEN_STATUS with no tenant counted");
  setup_tenant(0, 0, q, 0, 512, 0, 512, 0, 300, 5700);
  setup_tenant(1, q, 2 * q, 512, 512, 512, 512, 1024, 300, 5700);
  host_wr(MTR_RATE(0), 0, "tenant 0 rate");
  host_wr(MTR_RATE(1), 0, "tenant 1 rate");
  host_wr(MTR_RATE(2), 0, "tenant 2 rate");
  check(!host_wr(MTR_TEN_EN, 0x3, "tenants 0 and 1 at RSV 5,700"), "tenants 0 and 1 enabled");
  check(rd(MTR_TEN_STATUS) == status_word(0x3, 0), "TEN_STATUS of two enabled tenants");

  // kept packets of tenant 0 after a soft reset, then the disable
  set_busy(0x1);
  check(rd(MTR_TEN_STATUS) == status_word(0x3, 0x1), "TEN_STATUS of an enabled tenant with egress busy");
  check(host_wr(MTR_CMEM_BASE(0), 16, "CMEM_BASE of an enabled busy tenant"), "CMEM_BASE locked while enabled");
  check(!host_wr(MTR_TEN_EN, 0x2, "disable tenant 0 with beats waiting"), "disable with beats waiting accepted");
  check(last_waits == 1, "the disable takes one wait state");
  check(rd(MTR_TEN_STATUS) == status_word(0x2, 0x1), "TEN_STATUS of a disabled tenant with egress busy");

  // the egress words stay locked, the others unlock
  check(host_wr(MTR_EGR_BASE(0), 2048, "EGR_BASE of a busy tenant"), "EGR_BASE locked while busy");
  check(host_wr(MTR_EGR_SIZE(0), 200, "EGR_SIZE of a busy tenant"), "EGR_SIZE locked while busy");
  check(host_wr(MTR_RATE(0), 50, "RATE of a busy tenant"), "RATE locked while busy");
  check(rd(MTR_EGR_BASE(0)) == 0 && rd(MTR_EGR_SIZE(0)) == 300 && rd(MTR_RATE(0)) == 0,
        "refused writes leave the egress words");
  check(!host_wr(MTR_CMEM_BASE(0), 16, "CMEM_BASE of a busy tenant no longer counted"), "CMEM_BASE unlocked");
  check(!host_wr(MTR_RSV(0), 5000, "RSV of a busy tenant no longer counted"), "RSV unlocked");
  check(rd(MTR_CMEM_BASE(0)) == 16 && rd(MTR_RSV(0)) == 5000, "accepted writes of a busy tenant");
  host_wr(MTR_RSV(0), 5700, "RSV of the busy tenant back to 5,700");

  // the busy tenant's RSV is out of the sum
  check(!host_wr(MTR_SYM_CYCLES, 5700, "SYM_CYCLES at the RSV of tenant 1 alone"), "SYM_CYCLES 5,700 accepted");
  check(!host_wr(MTR_SYM_CYCLES, MTR_SYM_CYCLES_RESET, "SYM_CYCLES back"), "SYM_CYCLES 11,400 accepted");

  // a new tenant beside tenant 1 on partitions of its own, then on the busy egress range
  setup_tenant(2, 2 * q, 3 * q, 1024, 512, 1024, 512, 2048, 300, 5700);
  check(!host_wr(MTR_TEN_EN, 0x6, "tenant 2 at RSV 5,700 beside tenant 1 and busy tenant 0"),
        "a new tenant accepted with the busy tenant's RSV out of the sum");
  check(rd(MTR_TEN_STATUS) == status_word(0x6, 0x1), "TEN_STATUS with tenants 1 and 2 enabled");
  check(!host_wr(MTR_TEN_EN, 0x2, "disable tenant 2"), "tenant 2 disabled");
  check(!host_wr(MTR_EGR_BASE(2), 200, "tenant 2 on the busy egress range"), "EGR_BASE of tenant 2 written");
  check(host_wr(MTR_TEN_EN, 0x6, "tenant 2 on the busy egress partition"), "overlap with a busy egress partition refused");
  check(dut->csr_ten_en == 0x2, "tenant 2 stays disabled after the refusal");
  check_host_regs("after the refusal beside a busy partition");

  // the other partitions of the busy tenant are free
  host_wr(MTR_EGR_BASE(2), 2048, "tenant 2 egress back on its own range");
  host_wr(MTR_CMEM_BASE(2), 0, "tenant 2 CMEM_BASE on the busy tenant's range");
  host_wr(MTR_CMEM_LIMIT(2), q, "tenant 2 CMEM_LIMIT on the busy tenant's range");
  host_wr(MTR_AING_BASE(2), 0, "tenant 2 AING_BASE on the busy tenant's range");
  host_wr(MTR_LING_BASE(2), 0, "tenant 2 LING_BASE on the busy tenant's range");
  check(!host_wr(MTR_TEN_EN, 0x6, "tenant 2 on the busy tenant's other partitions"),
        "the busy tenant's CMEM and rings are free");
  check(!host_wr(MTR_TEN_EN, 0x0, "disable tenants 1 and 2"), "tenants 1 and 2 disabled");

  // TEN_STATUS samples the port in the cycle before the setup cycle
  dut->io_csr_egr_busy = 0;
  check(rd(MTR_TEN_STATUS) == status_word(0, 0x1), "TEN_STATUS of the setup cycle, busy falls in it");
  check(rd(MTR_TEN_STATUS) == 0, "TEN_STATUS once the egress is empty");
  model.busy = 0;
  check(!wr(MTR_TEN_STATUS, 0xFFFFFFFFu), "write of TEN_STATUS is ignored without pslverr");
  check(rd(MTR_TEN_STATUS) == 0, "TEN_STATUS after a write");
  check(!host_wr(MTR_EGR_BASE(0), 2048, "EGR_BASE once the egress is empty"), "EGR_BASE unlocked once empty");
  host_wr(MTR_EGR_BASE(0), 0, "EGR_BASE of tenant 0 back to 0");
  check(!host_wr(MTR_EGR_BASE(2), 200, "tenant 2 on tenant 0's egress range"), "EGR_BASE of tenant 2 written");
  host_wr(MTR_CMEM_BASE(2), 2 * q, "tenant 2 CMEM_BASE");
  host_wr(MTR_CMEM_LIMIT(2), 3 * q, "tenant 2 CMEM_LIMIT");
  host_wr(MTR_AING_BASE(2), 1024, "tenant 2 AING_BASE");
  host_wr(MTR_LING_BASE(2), 1024, "tenant 2 LING_BASE");
  check(!host_wr(MTR_TEN_EN, 0x4, "tenant 2 once tenant 0's partition is empty"), "tenant 2 accepted once the egress is empty");
  check(rd(MTR_TEN_STATUS) == status_word(0x4, 0), "TEN_STATUS of tenant 2");
  check(!host_wr(MTR_TEN_EN, 0x0, "disable tenant 2"), "tenant 2 disabled");

  // a live tenant is counted, and once live falls only its egress words stay locked
  check(!host_wr(MTR_TEN_EN, 0x2, "tenant 1 alone"), "tenant 1 enabled");
  set_live(0x2);
  set_busy(0x2);
  check(!host_wr(MTR_TEN_EN, 0x0, "disable tenant 1 with live jobs"), "disable of a live tenant accepted");
  check(rd(MTR_TEN_STATUS) == status_word(0x2, 0x2), "TEN_STATUS of a live tenant with egress busy");
  check(host_wr(MTR_FBUD(1), 3, "FBUD of a live tenant"), "FBUD locked while live");
  set_live(0);
  check(rd(MTR_TEN_STATUS) == status_word(0, 0x2), "TEN_STATUS once live falls");
  check(host_wr(MTR_EGR_SIZE(1), 200, "EGR_SIZE after live falls with egress busy"), "EGR_SIZE locked while busy");
  check(!host_wr(MTR_FBUD(1), 3, "FBUD after live falls with egress busy"), "FBUD unlocked once live falls");
  set_busy(0);
  check(rd(MTR_TEN_STATUS) == 0, "TEN_STATUS once both fall");
  check(!host_wr(MTR_EGR_SIZE(1), 200, "EGR_SIZE once the egress is empty"), "EGR_SIZE unlocked once empty");
  check_host_regs("after the egress busy case");
}

// A disabled tenant with live jobs keeps its quantum and RSV in the sums and its host block locked.
static void check_live_tenant() {
  host_clear();
  const uint32_t q = CMEM_DEPTH / TEN;
  check(!host_wr(MTR_SYM_CYCLES, 20000, "long symbol"), "SYM_CYCLES 20,000 accepted");
  setup_tenant(0, 0, q, 0, 1024, 0, 1024, 0, 1024, 5800);
  host_wr(MTR_RATE(0), 100, "tenant 0 rate");
  setup_tenant(1, q, 2 * q, 1024, 256, 1024, 256, 1024, 1024, 3744);
  setup_tenant(2, 2 * q, 3 * q, 1280, 256, 1280, 256, 2048, 1024, 5312);
  host_wr(MTR_RATE(1), 0, "tenant 1 rate");
  host_wr(MTR_RATE(2), 0, "tenant 2 rate");
  check(!host_wr(MTR_TEN_EN, 0x3, "tenants 0 and 1"), "tenants 0 and 1 enabled");
  set_live(0x2);
  check(!host_wr(MTR_TEN_EN, 0x1, "disable tenant 1 with live jobs"), "disable of a live tenant accepted");
  check(last_waits == 1, "the disable takes one wait state");
  check(host_wr(MTR_RSV(1), 100, "RSV of a disabled live tenant"), "RSV of a live tenant locked");
  check(host_wr(MTR_AING_BASE(1), 0, "AING_BASE of a disabled live tenant"), "AING_BASE of a live tenant locked");
  // 100 x (181 + 117 + 166) = 46,400 > 256 x 181 = 46,336 with tenant 1 counted, 34,700 without.
  check(host_wr(MTR_TEN_EN, 0x5, "tenant 2 beside a live tenant 1"), "tenant 2 refused while tenant 1 is live");
  check_host_regs("after the refusal beside a live tenant");
  set_live(0);
  check(!host_wr(MTR_RSV(1), 100, "RSV after live falls"), "host block unlocked when live falls");
  check(!host_wr(MTR_TEN_EN, 0x5, "tenant 2 after live falls"), "tenant 2 accepted once tenant 1 has ended");
}

// A SYM_CYCLES write below the RSV sum of the counted tenants is refused and leaves SYM_CYCLES.
static void check_sym_write() {
  host_clear();
  quarter_tenant(0, 512, 5800, 0);
  quarter_tenant(1, 512, 3744, 0);
  check(!host_wr(MTR_TEN_EN, 0x3, "two tenants for the symbol case"), "two tenants enabled");
  check(host_wr(MTR_SYM_CYCLES, 9543, "SYM_CYCLES below the RSV sum"), "SYM_CYCLES 9,543 refused");
  check(rd(MTR_SYM_CYCLES) == MTR_SYM_CYCLES_RESET, "SYM_CYCLES unchanged after the refusal");
  check_host_regs("after the SYM_CYCLES refusal");
  check(!host_wr(MTR_SYM_CYCLES, 9544, "SYM_CYCLES at the RSV sum"), "SYM_CYCLES 9,544 accepted");
  check(rd(MTR_SYM_CYCLES) == 9544 && dut->csr_host_sym_cycles == 9544, "SYM_CYCLES 9,544 in force");
  set_live(0x2);
  host_wr(MTR_TEN_EN, 0x1, "disable tenant 1 with live jobs");
  check(host_wr(MTR_SYM_CYCLES, 5800, "SYM_CYCLES beside a live tenant"), "live tenant keeps its RSV in the sum");
  set_live(0);
  check(!host_wr(MTR_SYM_CYCLES, 5800, "SYM_CYCLES after live falls"), "SYM_CYCLES 5,800 accepted after live falls");
  host_wr(MTR_SYM_CYCLES, MTR_SYM_CYCLES_RESET, "symbol length back");
}

// Worked configurations of the ingress backlog section: accepted at the smallest rings and
// refused with one entry fewer on either ring of any tenant.
struct WorkedMix {
  const char* name;
  int count;
  uint32_t rsv[TEN];
  uint32_t rate[TEN];
  uint32_t ring_full[TEN];   // entries stated for the full size, zero where none is stated
  uint32_t ring_small[TEN];  // and for 8 antennas and 4 layers
};

static void check_worked(const WorkedMix& mix) {
  host_clear();
  const uint32_t mask = (1u << mix.count) - 1;
  const uint32_t q = CMEM_DEPTH / TEN;
  for (int t = 0; t < mix.count; t++) {
    model.reg[t].rsv = mix.rsv[t];
    model.reg[t].rate = mix.rate[t];
  }
  uint32_t ring[TEN] = {};
  uint32_t total = 0;
  for (int t = 0; t < mix.count; t++) {
    ring[t] = model.ring_min(t, mask);
    total += ring[t];
    const uint32_t stated = (PARAM_ANT == 64) ? mix.ring_full[t] : mix.ring_small[t];
    if (stated != 0) {
      check(ring[t] == stated, std::string(mix.name) + ": ring of tenant " + std::to_string(t) +
                                   " as the ingress backlog section states");
    }
  }
  printf("%s: rings", mix.name);
  for (int t = 0; t < mix.count; t++) printf(" %u", ring[t]);
  printf(" (%u of %u)\n", total, MTR_AING_DEPTH);
  if (total > MTR_AING_DEPTH) {
    // The mix does not fit the rings at this size, so even an even split is refused.
    for (int t = 0; t < mix.count; t++) {
      const uint32_t even = MTR_AING_DEPTH / mix.count;
      setup_tenant(t, t * q, (t + 1) * q, t * even, even, t * even, even, t * 1024u, 1024u, mix.rsv[t]);
      host_wr(MTR_RATE(t), mix.rate[t], std::string(mix.name) + ": rate");
    }
    check(host_wr(MTR_TEN_EN, mask, std::string(mix.name) + ": even split"), std::string(mix.name) + ": refused where it does not fit");
    return;
  }
  uint32_t base = 0;
  for (int t = 0; t < mix.count; t++) {
    setup_tenant(t, t * q, (t + 1) * q, base, ring[t], base, ring[t], t * 1024u, 1024u, mix.rsv[t]);
    host_wr(MTR_RATE(t), mix.rate[t], std::string(mix.name) + ": rate");
    base += ring[t];
  }
  check(!host_wr(MTR_TEN_EN, mask, std::string(mix.name) + ": smallest rings"), std::string(mix.name) + ": accepted");
  for (int t = 0; t < mix.count; t++) {
    for (int layer = 0; layer < 2; layer++) {
      const uint32_t size_reg = layer ? MTR_LING_SIZE(t) : MTR_AING_SIZE(t);
      const std::string what = std::string(mix.name) + (layer ? ": layer" : ": antenna") + " ring of tenant " +
                               std::to_string(t) + " one short";
      host_wr(MTR_TEN_EN, 0, what);
      host_wr(size_reg, ring[t] - 1, what);
      check(host_wr(MTR_TEN_EN, mask, what), what + " refused");
      check_host_regs(what);
      host_wr(size_reg, ring[t], what);
    }
  }
}

// Seeded host writes and live changes against the model.
static void check_random_host(uint32_t seed) {
  host_clear();
  std::mt19937 rng(seed);
  auto pick = [&](int low, int high) { return (int)(low + (int)(rng() % (uint32_t)(high - low + 1))); };
  const int q = CMEM_DEPTH / TEN;
  const int checked_before = host_checked;
  const int refused_before = host_refused;
  for (int step = 0; step < 600; step++) {
    const int op = pick(0, 99);
    if (op < 50) {
      const int t = pick(0, TEN - 1);
      const int word = pick(0, 10);
      uint32_t value = 0;
      switch (word) {
        case 0: value = (uint32_t)std::max(0, t * q + pick(-q / 8, q / 8)); break;
        case 1: value = (uint32_t)std::max(0, (t + 1) * q + pick(-q / 8, q / 8)); break;
        case 2: case 4: value = (uint32_t)std::max(0, t * 512 + pick(-96, 96)); break;
        case 3: case 5: value = (uint32_t)pick(150, 560); break;
        case 6: value = (uint32_t)std::max(0, t * 1024 + pick(-64, 64)); break;
        case 7: value = (uint32_t)pick(0, 1100); break;
        case 8: value = (uint32_t)pick(0, 4000); break;
        case 9: value = rng() & 0xFFu; break;
        default: value = (uint32_t)pick(0, 70); break;
      }
      host_wr(MTR_HOST_TENANT(t) + 4u * (uint32_t)word, value, "random host block write");
    } else if (op < 80) {
      host_wr(MTR_TEN_EN, rng() & 0xFu, "random enable");
    } else if (op < 88) {
      host_wr(MTR_SYM_CYCLES, (uint32_t)pick(4000, 16000), "random symbol length");
    } else if (op < 94) {
      set_live((model.live & rng()) | (model.en & rng() & 0xFu));
    } else {
      set_busy((model.busy & rng()) | ((model.en | model.live) & rng() & 0xFu));
    }
    if (step % 100 == 99) check_host_regs("random host steps");
  }
  const int checked = host_checked - checked_before;
  const int refused = host_refused - refused_before;
  printf("random host writes: %d checked, %d refused\n", checked, refused);
  check(refused >= 20 && checked - refused >= 20, "random host writes reach both verdicts");
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = strtoul(strchr(arg, '=') + 1, nullptr, 10);
  printf("seed %u ANT %d LAY %d\n", seed, PARAM_ANT, PARAM_LAY);
  srand(seed);
  dut = new Vmtr_csr;

  // RESET
  dut->rst_n = 0;
  dut->psel = 0;
  dut->penable = 0;
  dut->slot_stb = 0;
  dut->sch_csr_push_done = 0;
  dut->sch_csr_push_err = 0;
  for (int w = 0; w < 4; w++) dut->sch_csr_cq_head[w] = 0;
  dut->sch_csr_cq_count = 0;
  dut->dlo_csr_rd_data = 0;
  dut->dlo_csr_report_jid = 0;
  dut->dlo_csr_gain_take = 0;
  dut->sch_csr_live = 0;
  dut->io_csr_egr_busy = 0;
  clear_events();
  for (int i = 0; i < 5; i++) {
    tick();
    check(!dut->pready, "pready low in reset");
  }
  dut->rst_n = 1;
  memset(pop_pulses, 0, sizeof(pop_pulses));
  memset(rst_pulses, 0, sizeof(rst_pulses));

  // access in the first cycle after reset
  bool err = false;
  uint32_t id = apb(false, MTR_HOST_PAGE + MTR_ID, 0, &err);
  check(id == MTR_ID_VALUE && !err, "ID right after reset");
  check(last_waits == 1, "one wait state on a read");
  check(!wr(MTR_TENANT_PAGE(0) + MTR_CFG_FLOOR, 0), "plain write");
  check(last_waits == 1, "one wait state on a write");
  check(rd(0x8000 + MTR_CQ_HEAD) == 0 && last_waits == 1, "unmapped page reads zero");
  check(!wr(0x5000 + MTR_CFG_RHO, 0x1234u), "write to an unmapped page is ignored");
  for (int t = 0; t < TEN; t++) check(rd(MTR_TENANT_PAGE(t) + MTR_CFG_RHO) == 0, "unmapped write did not alias a tenant");

  // RESET VALUES
  uint32_t params = rd(MTR_PARAMS);
  check(((params >> MTR_PARAMS_ANT_SHIFT) & 0xFF) == PARAM_ANT, "PARAMS ANT");
  check(((params >> MTR_PARAMS_LAY_SHIFT) & 0xFF) == PARAM_LAY, "PARAMS LAY");
  check(((params >> MTR_PARAMS_TEN_SHIFT) & 0xFF) == TEN, "PARAMS TEN");
  check(rd(MTR_TEN_EN) == 0, "TEN_EN reset");
  check(rd(MTR_SYM_CYCLES) == MTR_SYM_CYCLES_RESET, "SYM_CYCLES reset");
  check(rd(0x028) == 0, "offset 0x028 reads zero");
  check(!wr(0x028, 0x1234u) && rd(0x028) == 0, "a write to offset 0x028 is ignored");
  for (int t = 0; t < TEN; t++) {
    uint32_t p = MTR_TENANT_PAGE(t);
    check(rd(p + MTR_CFG_NPRB) == MTR_CFG_NPRB_RESET, "CFG_NPRB reset");
    check(rd(p + MTR_CFG_BUNDLE) == MTR_CFG_BUNDLE_RESET, "CFG_BUNDLE reset");
    check(rd(p + MTR_CFG_KINDS) == MTR_CFG_KINDS_RESET, "CFG_KINDS reset");
    check(rd(p + MTR_CFG_LLR_SCALE) == MTR_CFG_LLR_SCALE_RESET, "CFG_LLR_SCALE reset");
    check(rd(p + MTR_CFG_UL_DEADLINE) == MTR_CFG_UL_DEADLINE_RESET, "CFG_UL_DEADLINE reset");
    check(rd(p + MTR_CFG_RHO) == 0 && rd(p + MTR_CFG_FLOOR) == 0, "CFG_RHO and FLOOR reset");
    check(rd(p + MTR_ERR_COUNT) == 0 && rd(p + MTR_ERR_LOG) == 0, "error log empty");
    check(rd(p + MTR_CNT_ADMIT) == 0, "counter reset");
  }
  check(bits64(dut->csr_cfg_nprb, 9, 9) == 273, "committed NPRB reset");
  check(rd(0xF00) == 0, "unmapped host offset reads zero");

  // SHADOW AND COMMIT
  uint32_t p1 = MTR_TENANT_PAGE(1);
  check(!wr(p1 + MTR_CFG_RHO, 0x12345678u), "RHO write");
  check(!wr(p1 + MTR_CFG_BUNDLE, 2), "BUNDLE write");
  check(rd(p1 + MTR_CFG_RHO) == 0x12345678u, "RHO shadow readback");
  check(bits(dut->csr_cfg_rho, 32, 32) == 0, "RHO not committed before commit");
  dut->slot_stb = 1;
  tick();
  dut->slot_stb = 0;
  check(bits(dut->csr_cfg_rho, 32, 32) == 0, "no commit without request");
  check(!wr(p1 + MTR_COMMIT, 1), "COMMIT write");
  check(rd(p1 + MTR_COMMIT) == 1, "COMMIT pending");
  for (int i = 0; i < 10; i++) tick();
  check(bits(dut->csr_cfg_rho, 32, 32) == 0, "commit waits for the slot strobe");
  dut->slot_stb = 1;
  tick();
  dut->slot_stb = 0;
  tick();
  check(bits(dut->csr_cfg_rho, 32, 32) == 0x12345678u, "RHO committed at strobe");
  check(bits64(dut->csr_cfg_bundle, 2, 2) == 2, "BUNDLE committed at strobe");
  check(bits(dut->csr_cfg_rho, 0, 32) == 0, "tenant 0 untouched by tenant 1 commit");
  check(rd(p1 + MTR_COMMIT) == 0, "COMMIT clears");

  // HOST PARTITIONS AND ENABLE CHECK
  check_host_partitions();

  // DESCRIPTOR PUSH
  check(!wr(p1 + MTR_DESC0, 0x11111111u), "DESC0");
  check(!wr(p1 + MTR_DESC1, 0x22222222u), "DESC1");
  push_err_code = MTR_VE_NONE;
  check(!wr(p1 + MTR_DESC2, 0x33333333u), "accepted push");
  check(pushed.size() == 3 && pushed[0] == 0x11111111u && pushed[1] == 0x22222222u &&
            pushed[2] == 0x33333333u,
        "pushed descriptor words");
  push_err_code = MTR_VE_PRB;
  check(wr(p1 + MTR_DESC2, 0x44444444u), "refused push raises pslverr");

  // ERROR LOG ORDER AND COUNTERS
  clear_events();
  set_event(0, 1, MTR_EL_JOB, MTR_ST_DEADLINE, 0x5A, 7);
  set_event(4, 1, MTR_EL_CMEM, 0, 0x00, 3);
  dut->cm_csr_cnt_wrfault = 0x2;
  set_event(2, 0, MTR_EL_DROP, 0, 0x01, 1);
  tick();
  clear_events();
  tick();
  check((rd(p1 + MTR_ERR_COUNT) & 0x1F) == 2, "two entries for tenant 1");
  uint32_t e1 = rd(p1 + MTR_ERR_LOG);
  uint32_t e2 = rd(p1 + MTR_ERR_LOG);
  check(MTR_EL_SRC(e1) == MTR_EL_JOB && MTR_EL_CODE(e1) == MTR_ST_DEADLINE && MTR_EL_TAG(e1) == 0x5A &&
            MTR_EL_INFO(e1) == 7,
        "first entry from the scheduler");
  check(MTR_EL_SRC(e2) == MTR_EL_CMEM && MTR_EL_INFO(e2) == 3, "second entry from cmem");
  check(rd(p1 + MTR_ERR_LOG) == 0, "log empty after two pops");
  check(rd(p1 + MTR_CNT_ABORT(MTR_ST_DEADLINE)) == 1, "deadline abort counted");
  check(rd(p1 + MTR_CNT_CMEM_FAULT) == 1, "cmem fault counted");
  check(rd(MTR_TENANT_PAGE(0) + MTR_CNT_ABORT(MTR_ST_DEADLINE)) == 0, "tenant 0 counters untouched");
  check((rd(MTR_TENANT_PAGE(0) + MTR_ERR_COUNT) & 0x1F) == 1, "tenant 0 got its own entry only");
  // overflow of the log
  for (int i = 0; i < 18; i++) {
    set_event(1, 3, MTR_EL_DROP, 0, i, 0);
    tick();
  }
  clear_events();
  tick();
  uint32_t p3 = MTR_TENANT_PAGE(3);
  uint32_t cnt = rd(p3 + MTR_ERR_COUNT);
  check((cnt & 0x1F) == 16 && (cnt >> 31), "full log keeps 16 and flags the loss");
  check(MTR_EL_TAG(rd(p3 + MTR_ERR_LOG)) == 0, "oldest entry first");
  check((rd(p3 + MTR_ERR_COUNT) >> 31) == 0, "loss flag clears on read");

  // COUNTER PULSES
  dut->sch_csr_cnt_admit = 0x2;
  dut->sch_csr_cnt_done = 0x2;
  dut->io_csr_cnt_drop = 0x2;
  dut->io_csr_cnt_lay_drop = 0x2;
  dut->gr_csr_cnt_est_drop = 0x2;
  dut->ldl_csr_cnt_floor = 0x2;
  tick();
  clear_events();
  check(rd(p1 + MTR_CNT_ADMIT) == 1, "admit counter");
  check(rd(p1 + MTR_CNT_DONE) == 1, "done counter");
  check(rd(p1 + MTR_CNT_DROP) == 2, "drop counter adds both streams");
  check(rd(p1 + MTR_CNT_EST_DROP) == 1, "est drop counter");
  check(rd(p1 + MTR_CNT_PIVOT) == 1, "pivot counter");
  check(rd(p1 + MTR_CNT_REFUSED) == 0, "refused counter without push events");

  // INTERRUPTS
  check(!wr(p1 + MTR_IRQ_ENABLE, MTR_IRQ_PIVOT), "irq enable");
  check((dut->irq_tenant >> 1) & 1, "pivot interrupt raised");
  check((dut->irq_tenant & 1) == 0, "tenant 0 interrupt quiet");
  check(!wr(p1 + MTR_IRQ_STATUS, MTR_IRQ_PIVOT), "irq clear");
  check(((dut->irq_tenant >> 1) & 1) == 0, "pivot interrupt cleared");

  // COMPLETION QUEUE POP
  dut->sch_csr_cq_head[2] = MTR_CQ_VALID | 0x0042u;
  dut->sch_csr_cq_count = 1u << 10;
  tick();
  int before = pop_pulses[2];
  check(rd(MTR_TENANT_PAGE(2) + MTR_CQ_HEAD) == (MTR_CQ_VALID | 0x0042u), "CQ head read");
  check(pop_pulses[2] == before + 1, "CQ read pops once");
  check(pop_pulses[1] == 0 && pop_pulses[0] == 0, "no pop for other tenants");
  dut->sch_csr_cq_head[2] = 0;
  dut->sch_csr_cq_count = 0;
  tick();
  before = pop_pulses[2];
  check(rd(MTR_TENANT_PAGE(2) + MTR_CQ_HEAD) == 0, "empty CQ reads zero");
  check(pop_pulses[2] == before, "empty CQ read does not pop");

  // SOFT RESET TIMING
  // Every cycle is also checked against the soft reset model in tick().
  check(!wr(MTR_TEN_RST, 0x4), "TEN_RST write");
  check(rst_pulses[2] == 1 && rst_pulses[0] == 0, "one reset pulse for tenant 2");
  check(rst_start[2] == last_pready, "soft reset starts in the pready cycle");
  check(rd(MTR_TEN_RST) == 0x4, "TEN_RST reads one while active");
  const uint64_t start2 = rst_start[2];

  // a write of tenants 1 and 2 while 2 is in reset starts tenant 1 only
  apb_at(start2 + 8, true, MTR_TEN_RST, 0x6);
  check(rst_pulses[2] == 1 && rst_pulses[1] == 1, "a write during the reset starts only the idle tenant");
  const uint64_t start1 = rst_start[1];
  check(start1 == start2 + 8, "second reset starts in its pready cycle");

  // the last cycle of tenant 2's reset, then the first without it
  check(apb_at(start2 + 16, false, MTR_TEN_RST, 0) == 0x6, "TEN_RST read in the last cycle of the reset");
  check(apb_at(start2 + 20, false, MTR_TEN_RST, 0) == 0x2, "TEN_RST read after the reset of tenant 2");

  // A write whose access cycle is the last reset cycle is ignored, one a cycle later is taken.
  apb_at(start1 + 16, true, MTR_TEN_RST, 0x2);
  check(rst_pulses[1] == 1, "a write in the last reset cycle is ignored");
  for (int i = 0; i < 20; i++) tick();
  check(!wr(MTR_TEN_RST, 0x8), "TEN_RST write of tenant 3");
  const uint64_t start3 = rst_start[3];
  apb_at(start3 + 17, true, MTR_TEN_RST, 0x8);
  check(rst_pulses[3] == 2 && rst_start[3] == start3 + 17, "a write right after the reset starts a new one");
  check(rd(MTR_TEN_RST) == 0x8, "TEN_RST reads one for the new reset");

  for (int i = 0; i < 20; i++) tick();
  check(rd(MTR_TEN_RST) == 0, "soft reset ends");
  check(rd(MTR_TENANT_PAGE(1) + MTR_CFG_RHO) == 0x12345678u, "configuration kept across soft reset");
  check(rst_next_checks > 0, "next-cycle soft reset outputs checked");
  printf("soft reset: %d cycles of the next-cycle outputs checked\n", rst_next_checks);

  // RANKING
  uint32_t* rank_words = words(dut->gr_csr_rank);
  const int rank_idx_w = PARAM_LAY > 1 ? 32 - __builtin_clz(PARAM_LAY - 1) : 1;
  for (int w = 0; w < (TEN * PARAM_LAY * rank_idx_w + 31) / 32; w++) rank_words[w] = 0;
  for (int r = 0; r < PARAM_LAY; r++) {
    int idx_w = rank_idx_w;
    int bit = (1 * PARAM_LAY + r) * idx_w;
    uint32_t val = (PARAM_LAY - 1 - r);
    for (int i = 0; i < idx_w; i++) {
      uint32_t& word = rank_words[(bit + i) / 32];
      uint32_t mask = 1u << ((bit + i) % 32);
      word = (val >> i) & 1 ? (word | mask) : (word & ~mask);
    }
  }
  dut->gr_csr_rank_valid = 0x2;
  tick();
  clear_events();
  uint32_t r0 = rd(p1 + MTR_RANK0);
  check((r0 & 0xF) == (uint32_t)(PARAM_LAY - 1), "rank 0 field");
  if (PARAM_LAY > 1) check(((r0 >> 4) & 0xF) == (uint32_t)(PARAM_LAY - 2), "rank 1 field");

  // ZF CONFIGURATION AND DL GAINS
  {
    uint32_t p2 = MTR_TENANT_PAGE(2);
    for (int t = 0; t < TEN; t++) {
      uint32_t p = MTR_TENANT_PAGE(t);
      check(rd(p + MTR_CFG_ZF_SIGMA2) == 0 && rd(p + MTR_CFG_ZF_POWER) == 0, "ZF registers reset");
      check(rd(p + MTR_DL_GAIN(0)) == MTR_DL_GAIN_RESET, "DL_GAIN 0 reset");
      check(rd(p + MTR_DL_GAIN(PARAM_ANT - 1)) == MTR_DL_GAIN_RESET, "DL_GAIN last reset");
    }
    check(bits(dut->csr_cfg_dl_gain, 32 * (2 * PARAM_ANT + 5), 32) == MTR_DL_GAIN_RESET,
          "committed gain reset");
    check(!wr(p2 + MTR_CFG_ZF_SIGMA2, 0x00ABCDEFu), "ZF sigma2 write");
    check(!wr(p2 + MTR_CFG_ZF_POWER, 0x01000000u), "ZF power write");
    const uint32_t gain = MTR_DL_GAIN_VALUE(-8192, 12288);
    check(!wr(p2 + MTR_DL_GAIN(5), gain), "DL_GAIN write");
    check(!wr(p2 + MTR_DL_GAIN(PARAM_ANT - 1), 0x7FFF8000u), "last DL_GAIN write");
    check(!wr(p2 + MTR_DL_GAIN(PARAM_ANT), 0x12345678u), "DL_GAIN past ANT is ignored");
    check(rd(p2 + MTR_DL_GAIN(PARAM_ANT)) == 0, "DL_GAIN past ANT reads zero");
    check(rd(p2 + MTR_DL_GAIN(5)) == gain, "DL_GAIN shadow readback");
    check(bits(dut->csr_cfg_dl_gain, 32 * (2 * PARAM_ANT + 5), 32) == MTR_DL_GAIN_RESET,
          "gain waits for the commit");
    check(!wr(p2 + MTR_COMMIT, 1), "commit tenant 2");
    dut->slot_stb = 1;
    tick();
    dut->slot_stb = 0;
    tick();
    check(bits(dut->csr_cfg_zf_sigma2, 64, 32) == 0x00ABCDEFu, "ZF sigma2 committed");
    check(bits(dut->csr_cfg_zf_power, 64, 32) == 0x01000000u, "ZF power committed");
    check(bits(dut->csr_cfg_zf_sigma2, 32, 32) == 0, "tenant 1 sigma2 untouched");

    // DL GAINS, copied only when mtr_dlout takes them at the start of a DL job
    const int g5 = 32 * (2 * PARAM_ANT + 5);
    check(((dut->csr_cfg_dl_gain_pending >> 2) & 1) == 1, "gain copy pending after the commit");
    check(((dut->csr_cfg_dl_gain_pending >> 1) & 1) == 1, "tenant 1 still pending from its commit");
    check(bits(dut->csr_cfg_dl_gain, g5, 32) == MTR_DL_GAIN_RESET, "gain waits for its DL job");
    check(bits(dut->csr_cfg_dl_gain_shadow, g5, 32) == gain, "shadow gain on the copy port");
    for (int i = 0; i < 8; i++) tick();
    check(bits(dut->csr_cfg_dl_gain, g5, 32) == MTR_DL_GAIN_RESET, "gain still waits without a take");
    const uint32_t gain_late = MTR_DL_GAIN_VALUE(4096, -4096);
    check(!wr(p2 + MTR_DL_GAIN(5), gain_late), "DL_GAIN write after the strobe");

    // The take of cycle c + 1 copies the shadow gains of cycle c, so a write landing in cycle c
    // stays in the shadow only.
    const uint32_t gain_next = MTR_DL_GAIN_VALUE(100, 200);
    dut->psel = 1;
    dut->penable = 0;
    dut->pwrite = 1;
    dut->paddr = p2 + MTR_DL_GAIN(5);
    dut->pwdata = gain_next;
    tick();
    dut->penable = 1;
    tick();
    dut->dlo_csr_gain_take = 1u << 2;
    dut->clk = 0;
    dut->eval();
    check(dut->pready, "write completes with the take");
    tick();
    dut->dlo_csr_gain_take = 0;
    dut->psel = 0;
    dut->penable = 0;
    tick();
    check(bits(dut->csr_cfg_dl_gain, g5, 32) == gain_late, "take copies the shadow of the cycle before");
    check(bits(dut->csr_cfg_dl_gain, 32 * (2 * PARAM_ANT + PARAM_ANT - 1), 32) == 0x7FFF8000u,
          "last gain copied");
    check(bits(dut->csr_cfg_dl_gain, 32 * (1 * PARAM_ANT + 5), 32) == MTR_DL_GAIN_RESET,
          "tenant 1 gain untouched");
    check(((dut->csr_cfg_dl_gain_pending >> 2) & 1) == 0, "take clears the pending copy");
    check(((dut->csr_cfg_dl_gain_pending >> 1) & 1) == 1, "another tenant's copy stays pending");
    check(bits(dut->csr_cfg_dl_gain_shadow, g5, 32) == gain_next, "late write kept in the shadow");
    check(rd(p2 + MTR_DL_GAIN(5)) == gain_next, "DL_GAIN reads the shadow");

    // A take without a pending copy still copies, and a commit in the cycle of a take leaves the
    // next copy pending.
    check(!wr(p2 + MTR_COMMIT, 1), "second commit request");
    dut->slot_stb = 1;
    dut->dlo_csr_gain_take = 1u << 2;
    tick();
    dut->slot_stb = 0;
    dut->dlo_csr_gain_take = 0;
    tick();
    check(bits(dut->csr_cfg_dl_gain, g5, 32) == gain_next, "take beside a commit copies");
    check(((dut->csr_cfg_dl_gain_pending >> 2) & 1) == 1, "commit beside a take leaves a copy pending");
    dut->dlo_csr_gain_take = 1u << 2;
    tick();
    dut->dlo_csr_gain_take = 0;
    tick();
    check(((dut->csr_cfg_dl_gain_pending >> 2) & 1) == 0, "second take clears it");
  }

  // DL CLIP COUNTERS AND POWER REPORTS, read through mtr_dlout
  {
    uint32_t p3 = MTR_TENANT_PAGE(3);
    int before = dl_reads;
    check(rd(p3 + MTR_DL_CLIP(2)) == dl_word(3, 0, 2), "DL_CLIP read goes to mtr_dlout");
    check(last_waits == 2, "two wait states on a DL read");
    check(rd(MTR_TENANT_PAGE(0) + MTR_DL_POWER(PARAM_ANT - 1)) == dl_word(0, 1, PARAM_ANT - 1),
          "DL_POWER read goes to mtr_dlout");
    check(dl_reads == before + 2, "one request per DL read");
    check(!wr(p3 + MTR_DL_CLIP(2), 0xFFFFFFFFu), "write to DL_CLIP");
    check(dl_reads == before + 2, "a write sends no read request");
    check(rd(p3 + MTR_DL_CLIP(PARAM_ANT)) == 0 && dl_reads == before + 2,
          "offset past the last antenna reads zero without a request");
    check(rd(p3 + MTR_CFG_RHO) == 0 && dl_reads == before + 2, "other reads send no request");
  }

  // DL REPORTS AND INTERRUPTS
  {
    uint32_t p0 = MTR_TENANT_PAGE(0);
    check(rd(p0 + MTR_DL_REPORT) == 0, "DL_REPORT reset");
    dut->dlo_csr_report = 0x1;
    dut->dlo_csr_report_jid = 0x9;
    tick();
    clear_events();
    dut->dlo_csr_report = 0x1;
    dut->dlo_csr_report_jid = 0xA;
    tick();
    clear_events();
    uint32_t r = rd(p0 + MTR_DL_REPORT);
    check(MTR_DL_REPORT_JID(r) == 0xA && MTR_DL_REPORT_SEQ(r) == 2, "DL_REPORT job id and count");
    check(rd(MTR_TENANT_PAGE(1) + MTR_DL_REPORT) == 0, "DL_REPORT of another tenant");
    check((rd(p0 + MTR_IRQ_STATUS) & MTR_IRQ_DL_REPORT) != 0, "DL report interrupt status");
    check((rd(p0 + MTR_IRQ_STATUS) & MTR_IRQ_DL_CLIP) == 0, "no clip status yet");
    dut->dlo_csr_clip = 0x1;
    tick();
    clear_events();
    check((rd(p0 + MTR_IRQ_STATUS) & MTR_IRQ_DL_CLIP) != 0, "DL clip interrupt status");
    check((dut->irq_tenant & 1) == 0, "masked DL interrupts stay low");
    check(!wr(p0 + MTR_IRQ_ENABLE, MTR_IRQ_DL_CLIP), "enable clip interrupt");
    check(dut->irq_tenant & 1, "clip interrupt raised");
    check(!wr(p0 + MTR_IRQ_STATUS, MTR_IRQ_DL_CLIP | MTR_IRQ_DL_REPORT), "clear DL interrupts");
    check((dut->irq_tenant & 1) == 0, "clip interrupt cleared");
    check((rd(p0 + MTR_IRQ_STATUS) & (MTR_IRQ_DL_CLIP | MTR_IRQ_DL_REPORT)) == 0, "DL status cleared");
  }

  // ADMM AND AUTO COUNTERS
  {
    for (int i = 0; i < 5; i++) {
      dut->adm_csr_cnt_iter = (i < 3) ? 0x8 : 0xA;
      tick();
    }
    clear_events();
    check(rd(MTR_TENANT_PAGE(3) + MTR_CNT_ADMM_ITER) == 5, "ADMM iterations tenant 3");
    check(rd(MTR_TENANT_PAGE(1) + MTR_CNT_ADMM_ITER) == 2, "ADMM iterations tenant 1");
    check(rd(MTR_TENANT_PAGE(0) + MTR_CNT_ADMM_ITER) == 0, "ADMM iterations tenant 0");
    const int plan[6][3] = {{2, 0, 1}, {2, 0, 1}, {2, 1, 0}, {2, 1, 1}, {0, 0, 0}, {2, 0, 0}};
    for (const auto& g : plan) {
      dut->flt_csr_auto_valid = 1;
      dut->flt_csr_auto_tenant = g[0];
      dut->flt_csr_auto_bank = g[1];
      dut->flt_csr_auto_admm = g[2];
      tick();
    }
    clear_events();
    tick();
    uint32_t p2 = MTR_TENANT_PAGE(2);
    check(rd(p2 + MTR_CNT_AUTO_ADMM(0)) == 2, "AUTO ADMM groups bank 0");
    check(rd(p2 + MTR_CNT_AUTO_MMSE(0)) == 1, "AUTO MMSE groups bank 0");
    check(rd(p2 + MTR_CNT_AUTO_ADMM(1)) == 1, "AUTO ADMM groups bank 1");
    check(rd(p2 + MTR_CNT_AUTO_MMSE(1)) == 1, "AUTO MMSE groups bank 1");
    check(rd(MTR_TENANT_PAGE(0) + MTR_CNT_AUTO_MMSE(0)) == 1, "AUTO groups of tenant 0");
    check(rd(MTR_TENANT_PAGE(1) + MTR_CNT_AUTO_MMSE(0)) == 0, "no AUTO groups of tenant 1");
  }

  // HOST CHECKS
  check_share_rule();
  check_short_quantum();
  check_enable_breaks_earlier();
  check_live_tenant();
  check_egress_busy();
  check_sym_write();
  const WorkedMix mixes[] = {
      {"two 100 MHz MMSE", 2, {5700, 5700, 0, 0}, {100, 100, 0, 0}, {500, 500, 0, 0}, {612, 612, 0, 0}},
      {"ADMM beside MMSE", 2, {5800, 3744, 0, 0}, {100, 100, 0, 0}, {452, 502, 0, 0}, {0, 0, 0, 0}},
      {"four 50 MHz", 4, {2850, 2850, 2850, 2850}, {50, 50, 50, 50}, {512, 512, 512, 512}, {681, 681, 681, 681}},
      {"100 + 40 + 40 + 20 MHz", 4, {3744, 1600, 1600, 800}, {100, 40, 40, 20}, {720, 425, 425, 312},
       {1058, 560, 560, 380}},
      {"50 + 30 + 30 + 20 MHz", 4, {4384, 2630, 2630, 1753}, {50, 30, 30, 20}, {0, 0, 0, 0}, {661, 487, 487, 393}},
  };
  for (const WorkedMix& mix : mixes) check_worked(mix);
  check_random_host(seed);

  dut->final();
  delete dut;
  if (failures == 0) {
    printf("PASS mtr_csr\n");
    return 0;
  }
  printf("FAIL mtr_csr: %d checks failed\n", failures);
  return 1;
}
