// Register-block testbench: drives APB through the software register header.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "Vmtr_csr.h"
#include "verilated.h"
#include "../../../sw/mtr_regs.h"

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

static void tick() {
  dut->clk = 0;
  dut->eval();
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

// Smallest ingress partition the enable check accepts: 96 + ceil(RATE x BACKLOG_CYCLES / 256).
static uint32_t ingress_need(uint32_t rate, uint32_t backlog) {
  const uint32_t product = rate * backlog;
  return 96 + product / 256 + (product % 256 != 0 ? 1 : 0);
}

// A refused TEN_EN write leaves the enables, raises the host config interrupt and logs the mask.
static void check_refused(uint32_t mask, uint32_t enabled, const std::string& what) {
  check(wr(MTR_TEN_EN, mask), what + ": pslverr");
  check(rd(MTR_TEN_EN) == enabled, what + ": TEN_EN unchanged");
  check(rd(MTR_HOST_IRQ_STATUS) & MTR_HOST_IRQ_CONFIG, what + ": host config irq");
  uint32_t e = rd(MTR_HOST_ERR_LOG);
  check((e & MTR_EL_VALID) && MTR_EL_SRC(e) == MTR_EL_CONFIG && MTR_EL_TAG(e) == mask,
        what + ": EL_CONFIG entry with the mask");
  check((rd(MTR_HOST_ERR_COUNT) & 0x1F) == 0, what + ": one host log entry");
  check(!wr(MTR_HOST_IRQ_STATUS, MTR_HOST_IRQ_CONFIG), what + ": irq clear");
}

static void setup_tenant(int t, uint32_t cbase, uint32_t climit, uint32_t abase, uint32_t asize,
                         uint32_t lbase, uint32_t lsize, uint32_t ebase, uint32_t esize, uint32_t rsv) {
  check(!wr(MTR_CMEM_BASE(t), cbase), "cmem base write");
  check(!wr(MTR_CMEM_LIMIT(t), climit), "cmem limit write");
  check(!wr(MTR_AING_BASE(t), abase), "aing base write");
  check(!wr(MTR_AING_SIZE(t), asize), "aing size write");
  check(!wr(MTR_LING_BASE(t), lbase), "ling base write");
  check(!wr(MTR_LING_SIZE(t), lsize), "ling size write");
  check(!wr(MTR_EGR_BASE(t), ebase), "egr base write");
  check(!wr(MTR_EGR_SIZE(t), esize), "egr size write");
  check(!wr(MTR_RSV(t), rsv), "rsv write");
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
  check(rd(MTR_BACKLOG_CYCLES) == MTR_BACKLOG_CYCLES_RESET, "BACKLOG reset");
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
  int q = CMEM_DEPTH / 4;
  setup_tenant(0, 0, q, 0, 512, 0, 128, 0, 1024, 5700);
  setup_tenant(1, q, 2 * q, 512, 512, 128, 128, 1024, 1024, 5700);
  check(!wr(MTR_TEN_EN, 0x3), "enable two good tenants");
  check(rd(MTR_TEN_EN) == 0x3, "TEN_EN set");
  check(dut->csr_ten_en == 0x3, "csr_ten_en bus");
  check(wr(MTR_RSV(1), 100), "host block write of an enabled tenant refused");
  check(rd(MTR_RSV(1)) == 5700, "refused write leaves value");
  check(rd(MTR_HOST_IRQ_STATUS) & MTR_HOST_IRQ_CONFIG, "host config irq");
  {
    uint32_t e = rd(MTR_HOST_ERR_LOG);
    check((e & MTR_EL_VALID) && MTR_EL_SRC(e) == MTR_EL_CONFIG, "host log EL_CONFIG");
    check(MTR_EL_TAG(e) == 1, "EL_CONFIG tag names the tenant");
  }
  check(!wr(MTR_HOST_IRQ_STATUS, MTR_HOST_IRQ_CONFIG), "host irq clear");
  check((rd(MTR_HOST_IRQ_STATUS) & MTR_HOST_IRQ_CONFIG) == 0, "host irq cleared");
  // overlapping antenna ingress with tenant 1
  setup_tenant(2, 2 * q, 3 * q, 800, 512, 256, 512, 2048, 512, 0);
  check(wr(MTR_TEN_EN, 0x7), "overlapping partition refused");
  check(rd(MTR_TEN_EN) == 0x3, "TEN_EN unchanged after refusal");
  {
    uint32_t e = rd(MTR_HOST_ERR_LOG);
    check(MTR_EL_SRC(e) == MTR_EL_CONFIG && MTR_EL_TAG(e) == 0x7, "refused enable logs the mask");
  }
  // reservations over the symbol
  check(!wr(MTR_AING_BASE(2), 1024), "move tenant 2 ingress");
  check(!wr(MTR_RSV(2), 100), "rsv 2");
  check(wr(MTR_TEN_EN, 0x7), "reservation sum over symbol refused");
  check(!wr(MTR_RSV(2), 0), "rsv 2 zero");
  // ingress size check from RATE and BACKLOG_CYCLES
  check(!wr(MTR_RATE(2), 100), "rate 2");
  check(wr(MTR_TEN_EN, 0x7), "undersized ingress refused");
  check(!wr(MTR_HOST_IRQ_STATUS, MTR_HOST_IRQ_CONFIG), "host irq clear");
  while (rd(MTR_HOST_ERR_COUNT) & 0x1F) rd(MTR_HOST_ERR_LOG);

  // A window and rate whose product is not a multiple of 256 make the rounding visible.
  const uint32_t rate = 77, backlog = 300;
  const uint32_t need = ingress_need(rate, backlog);
  check(!wr(MTR_RATE(2), rate), "rate 2");
  check(!wr(MTR_BACKLOG_CYCLES, backlog), "BACKLOG write");
  check(rd(MTR_BACKLOG_CYCLES) == backlog, "BACKLOG readback");
  check(!wr(MTR_AING_SIZE(2), need - 1), "antenna ingress one short");
  check(!wr(MTR_LING_SIZE(2), need), "layer ingress sized to the rule");
  check_refused(0x7, 0x3, "antenna ingress one short");
  check(!wr(MTR_AING_SIZE(2), need), "antenna ingress sized to the rule");
  check(!wr(MTR_LING_SIZE(2), need - 1), "layer ingress one short");
  check_refused(0x7, 0x3, "layer ingress one short");

  // layer partitions above the old 512-vector memory
  check(!wr(MTR_LING_BASE(2), 0xFFFu), "LING_BASE all ones");
  check(rd(MTR_LING_BASE(2)) == 0xFFFu, "LING_BASE holds 12 bits");
  check(!wr(MTR_LING_BASE(2), 0x1FFFu), "LING_BASE past the field");
  check(rd(MTR_LING_BASE(2)) == 0xFFFu, "LING_BASE drops bits above 11");
  check(!wr(MTR_LING_BASE(2), MTR_LING_DEPTH - need + 1), "layer partition one past the memory");
  check(!wr(MTR_LING_SIZE(2), need), "layer size");
  check_refused(0x7, 0x3, "layer partition past the memory");
  check(!wr(MTR_LING_BASE(2), MTR_LING_DEPTH - need), "layer partition at the top of the memory");
  check(!wr(MTR_TEN_EN, 0x7), "enable third tenant");
  check(rd(MTR_TEN_EN) == 0x7, "TEN_EN with the third tenant");
  check((rd(MTR_HOST_IRQ_STATUS) & MTR_HOST_IRQ_CONFIG) == 0, "accepted enable raises no irq");
  check((rd(MTR_HOST_ERR_COUNT) & 0x1F) == 0, "accepted enable logs nothing");
  check(bits64(dut->csr_host_ling_base, 24, 12) == MTR_LING_DEPTH - need, "csr_host_ling_base bus");
  check(bits64(dut->csr_host_ling_size, 24, 12) == need, "csr_host_ling_size bus");
  check(!wr(MTR_TEN_EN, 0x3), "clearing a bit is never refused");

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
  check(!wr(MTR_TEN_RST, 0x4), "TEN_RST write");
  check(rst_pulses[2] == 1 && rst_pulses[0] == 0, "one reset pulse for tenant 2");
  check(rd(MTR_TEN_RST) == 0x4, "TEN_RST reads one while active");
  for (int i = 0; i < 20; i++) tick();
  check(rd(MTR_TEN_RST) == 0, "soft reset ends");
  check(rd(MTR_TENANT_PAGE(1) + MTR_CFG_RHO) == 0x12345678u, "configuration kept across soft reset");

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

  dut->final();
  delete dut;
  if (failures == 0) {
    printf("PASS mtr_csr\n");
    return 0;
  }
  printf("FAIL mtr_csr: %d checks failed\n", failures);
  return 1;
}
