#pragma once

#include <array>
#include <complex>
#include <map>
#include <cstdint>
#include <string>
#include <vector>

namespace mtr {

// CODES (mirror rtl/include/mtr_defs.vh)

enum JobType : int { JOB_EST = 0, JOB_UL = 1, JOB_DL = 2 };
enum Kind : int { KIND_MMSE = 0, KIND_ADMM = 1, KIND_AUTO = 2, KIND_ZF = 3 };
enum Mod : int { MOD_QPSK = 0, MOD_QAM16 = 1, MOD_QAM64 = 2, MOD_QAM256 = 3 };
enum Bundle : int { BUN_2 = 0, BUN_4 = 1, BUN_8 = 2, BUN_16 = 3 };

enum Status : int {
  ST_OK = 0,
  ST_MALFORMED = 1,
  ST_DEADLINE = 2,
  ST_OVERFLOW = 3,
  ST_LENGTH = 4,
  ST_PARTITION = 5,
  ST_RESET = 6,
  ST_NOT_READY = 7
};

enum PushError : int {
  VE_NONE = 0,
  VE_TYPE = 1,
  VE_PRB = 2,
  VE_LAYERS = 3,
  VE_MODE = 4,
  VE_MOD = 5,
  VE_ITER = 6,
  VE_WINDOW = 7,
  VE_CMEM = 8,
  VE_ADMIT = 9,
  VE_FBUDGET = 10,
  VE_QFULL = 11,
  VE_CQ_ROOM = 12,
  VE_DISABLED = 13,
  VE_BUNDLE = 14
};

// SIZES

// Build sizes; every derived figure follows rtl/include/mtr_cfg.vh.
struct Sizes {
  int ant = 64;
  int lay = 16;
  int ten = 4;

  int lane_ant() const { return ant / 4; }                   // antennas per lane beat
  int tiles() const { return ant / lay; }                    // vectors per ADMM tile op
  int cmem_w() const { return 64 * lay; }                    // coefficient word bits
  int rec_cwords() const { return 3 * ant / 8; }             // coefficient words per record
  int rec_words() const { return rec_cwords() + 1; }         // plus the header word
  int cmem_depth() const { return 8 * ant * lay; }           // coefficient words
  int llr_beat_w() const { return lay * 32; }                // llr_m beat bits
  int llr_vec_w() const { return lay * 8 * 6; }              // demapper output bits
  int aing_depth() const { return 2048; }                    // antenna ingress vectors, all tenants
  int ling_depth() const { return 2048; }                    // layer ingress vectors, all tenants
  int egr_depth() const { return 4096; }                     // egress beats, all tenants
  int dlq_depth() const { return 128; }                      // DL output FIFO vectors
};

// Full build (64, 16, 4) and layout build (8, 4, 4).
Sizes full_sizes();
Sizes layout_sizes();

// BIT VECTORS

// Little-endian bit vector of fixed width (cmem words, llr_m beats, headers).
struct Bits {
  int width = 0;
  std::vector<uint64_t> limb;

  Bits() = default;
  explicit Bits(int w) : width(w), limb((w + 63) / 64, 0) {}

  uint64_t get(int lsb, int w) const;                 // unsigned field, w <= 64
  int64_t get_signed(int lsb, int w) const;           // sign-extended field, w <= 64
  void set(int lsb, int w, uint64_t value);           // writes the low w bits of value
  bool operator==(const Bits& other) const { return width == other.width && limb == other.limb; }
  bool operator!=(const Bits& other) const { return !(*this == other); }
  std::string hex() const;                            // MSB first, width/4 digits
};

// SCALARS AND VECTORS

// Complex integer; the width of each part is given by the function using it.
struct CInt {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const CInt& o) const { return re == o.re && im == o.im; }
  bool operator!=(const CInt& o) const { return !(*this == o); }
};

using CVec = std::vector<CInt>;                 // vector, element 0 first
using CMat = std::vector<CInt>;                 // row-major matrix, size given by the caller
using CDouble = std::complex<double>;
using DVec = std::vector<CDouble>;
using DMat = std::vector<CDouble>;              // row-major

// Round half up of value / 2^shift (shift >= 0), as the interface defines "round".
int64_t round_shift(int64_t value, int shift);
// Clamp to [-2^(bits-1), 2^(bits-1)-1].
int64_t saturate(int64_t value, int bits);

// Pack a complex 16-bit vector {Q, I} per element into bits, element 0 low.
Bits pack_cvec16(const CVec& v);
// Unpack n complex 16-bit elements from bits.
CVec unpack_cvec16(const Bits& b, int n);

// CONFIGURATION

// Committed tenant page plus the tenant's host-page settings.
struct TenantCfg {
  int nprb = 273;
  int bundle = 1;                 // code, 2 << code PRBs per group
  unsigned kinds = 0x1;           // allowed EST kinds, bit per Kind
  uint32_t rho = 0;               // noise variance, LSB^2 of y
  uint32_t floor = 0;             // pivot floor, LSB^2 of y
  uint16_t llr_scale = 0x0100;    // unsigned Q8.8
  uint16_t ul_deadline = 11400;
  uint16_t dl_lead = 0;
  int admm_budget = 0;
  uint32_t auto_thr = 0;
  bool enabled = true;
  uint16_t rsv = 0;               // reserved array cycles per symbol R_T
  int fbud = 0;                   // filter budget F_T, groups per slot
  int rate = 0;                   // peak rate r_T, 1/256 vectors per cycle
  int cmem_base = 0;
  int cmem_limit = 0;
  int aing_base = 0, aing_size = 0;
  int ling_base = 0, ling_size = 0;
  int egr_base = 0, egr_size = 0;

  // Downlink and ZF settings
  uint32_t zf_sigma2 = 0;         // ZF noise variance sigma^2
  uint32_t zf_power = 0;          // ZF total transmit power P, LSB^2 of the antenna samples
  std::vector<uint32_t> dl_gain;  // DL_GAIN_a {gQ, gI}, Q2.14 each; empty means 0x00004000 on every antenna

  int prbs_per_group() const { return 2 << bundle; }
};

struct HostCfg {
  uint16_t sym_cycles = 11400;
  uint16_t backlog_cycles = 2048;  // BACKLOG_CYCLES is gone (reads zero); kept for older benches
};

// DESCRIPTORS

struct Desc {
  int type = JOB_UL;
  int tag = 0;
  int slot = 0;
  int sym = 0;
  int prb0 = 0;
  int nprb = 1;
  unsigned mask = 0xF;            // antenna group mask, bit k enables antennas 16k..16k+15 (ANT/4 at layout size)
  int layers = 16;
  int kind = KIND_MMSE;           // EST only
  int mod = MOD_QPSK;             // UL only
  int iter = 1;                   // ADMM iterations K

  std::array<uint32_t, 3> pack() const;                        // DESC0, DESC1, DESC2
  static Desc unpack(uint32_t desc0, uint32_t desc1, uint32_t desc2);
  int nvec() const { return 12 * nprb; }                       // subcarrier vectors of a data job
};

// STAGE: GRAM

// Gram stage output for one group, in the gram-to-ldl boundary format.
struct GramOut {
  CMat graw;                      // LAY x LAY exact Gram of the masked H, upper triangle (row <= col)
  CMat g;                         // LAY x LAY normalized N(G), upper triangle valid, 24-bit parts
  int exp = 0;                    // block exponent E = bitlen(max G[i][i] + rho)
  int64_t nrho = 0;               // N(rho), Q1.22
  int64_t nfloor = 0;             // N(floor), saturated to 2^23-1
  std::vector<uint64_t> norm;     // G[l][l] of this group (LAY), what the job's norms accumulate
};

// Masked H group (ANT rows x LAY columns, 16-bit parts) + rho + floor -> normalized Gram and exponent.
GramOut gram(const Sizes& sz, const CMat& h, unsigned mask, int layers, uint32_t rho, uint32_t pivot_floor);

// Normalization N(x) of a value in LSB^2 of y to the group exponent E (per part, no saturation).
int64_t normalize(int64_t value, int exp);

// Masked copy of an H group: rows of disabled antenna groups and columns l >= layers are zero.
CMat mask_h(const Sizes& sz, const CMat& h, unsigned mask, int layers);

// User ranking from accumulated norms, strongest first (LAY indices).
std::vector<int> rank_users(const Sizes& sz, const std::vector<uint64_t>& norm);
// RANK0 and RANK1 register values of a ranking (rank r in bits [4r +: 4]).
std::array<uint32_t, 2> rank_registers(const std::vector<int>& rank);

// STAGE: LDL

// Mantissa and exponent of mtr_recip and mtr_rsqrt.
struct MantExp {
  int64_t mant = 0;
  int exp = 0;
};

// Reciprocal by table plus one Newton-Raphson step: 1/x = mant * 2^-(23+exp).
MantExp recip(uint64_t x);
// Inverse square root by table plus one Newton-Raphson step: 1/sqrt(x) = mant * 2^-(23+exp).
MantExp rsqrt(uint64_t x);
// Table entries T[i] and R[i] of the two units.
int recip_table(int index);
int rsqrt_table(int index);

// LDL stage output for one group, in the ldl-to-filt boundary format (row r per beat).
struct LdlOut {
  CMat linv;                      // LAY x LAY L^-1 in Q5.18, entries c >= r zero (unit diagonal implied)
  std::vector<int64_t> dinv;      // r_r, D^-1 mantissa
  std::vector<int> dinv_exp;      // e_r
  std::vector<int64_t> pivot;     // d_r, Q1.22
  std::vector<int64_t> delta;     // delta_r, Q1.22 unsigned
  int exp = 0;                    // E
  int64_t nrho = 0;               // N(rho), Q1.22
  int64_t min_pivot = 0;          // smallest d_k over k < L, Q1.22
  bool floor_hit = false;         // any delta_k non-zero
  int k_first = 0;                // first floored layer (event info)
  int n_floor = 0;                // floored layers (event info)
  CMat lh;                        // LAY x LAY rows W of L^H as computed (Q5.18, j > k), for debug
};

// Normalized G with N(rho), N(floor) and layer count -> L^-1, D^-1, pivots, delta, flags.
LdlOut ldl(const Sizes& sz, const GramOut& g, int layers);

// Info field {jid[3:0], 3'b0, k_first[3:0], n_floor[4:0]} of the EL_PIVOT event of a floored group.
uint32_t pivot_event_info(const LdlOut& l, int jid);

// ldl-to-filt beat r packed as ldl_flt_linv (LAY x 48 bits, {Q, I} per entry).
Bits ldl_linv_beat(const Sizes& sz, const LdlOut& l, int row);

// STAGE: FILT

// Per-group inputs to mtr_filt that do not come through the ldl boundary.
struct FiltParams {
  int kind = KIND_MMSE;           // bank kind
  int layers = 16;
  unsigned mask = 0xF;
  uint32_t rho = 0;
  uint32_t auto_thr = 0;
  int admm_slot = 0;              // side-area slot index of an ADMM record within its bank
  int side_addr = 0;              // absolute cmem word address of that slot, written to the header
  bool auto_use_admm = false;     // AUTO decision for this group (from filt_auto_choose)
  uint32_t zf_power = 0;          // Pw of a ZF group
};

// Record of one group: REC_WORDS words (word 0 header), plus the 6-word side slot for ADMM.
struct Record {
  std::vector<Bits> words;        // REC_WORDS cmem words, header first
  std::vector<Bits> side;         // empty, or the ADMM inverse slot words
};

// Inverse stage of mtr_filt: upper triangle of A^-1 as 24-bit mantissas U with A^-1 = U x 2^b.
struct FiltInverse {
  CMat u;                         // LAY x LAY, upper triangle (i <= j), zero at i or j >= L
  int e_min = 0;
  int sb = 0;                     // sB
  int b = 0;                      // sB - 14 - e_min
};

FiltInverse filt_inverse(const Sizes& sz, const LdlOut& l, int layers);

// Filter product F = U H^H (LAY x ANT, exact) from the inverse and the masked H.
CMat filt_product(const Sizes& sz, const FiltInverse& inv, const CMat& h, int layers);

// ldl output + masked H -> the record words of the kind in p (KIND_AUTO takes p.auto_use_admm).
Record filt(const Sizes& sz, const LdlOut& l, const CMat& h, const FiltParams& p);


// AUTO choice for one group: ADMM when min pivot x 2^E < thr x 2^22 and fewer than budget groups of the
// job are ADMM so far (admm_used, which is also the slot index the group takes).
bool filt_auto_choose(const LdlOut& l, uint32_t auto_thr, int admm_used, int admm_budget);

// Decoded record header.
struct Header {
  int kind = 0;
  int shift = 0;                  // coefficient shift
  int layers = 0;
  bool floor_hit = false;
  int vexp = 0;                   // shared exponent of v (signed)
  int slot = 0;                   // ADMM side slot, absolute cmem word address
  int tshift = 0;                 // ADMM tile shift
  int64_t beta = 0;               // ADMM penalty N(rho), 24 bits
  std::vector<int> v;             // LAY, 16-bit v field per layer
  std::vector<int> mu;            // LAY, 16-bit mu field per layer
};

Header header_unpack(const Sizes& sz, const Bits& word);
Bits header_pack(const Sizes& sz, const Header& h);

// Pack a header and LAY x ANT 12-bit coefficients into REC_WORDS words.
Record record_pack(const Sizes& sz, const Header& h, const CMat& w);

// Coefficient W[layer][antenna] (12-bit I and Q mantissas) from a record.
CMat record_coefs(const Sizes& sz, const Record& r);
// Write one coefficient {Q, I} at index layer * ANT + antenna of words 1..REC_CWORDS.
void record_set_coef(const Sizes& sz, Record& r, int layer, int antenna, const CInt& w);

// STAGE: APPLY

// Record + antenna vector (ANT complex 16-bit) -> x (LAY complex, Q3.12); layers < 0 takes the header's.
CVec apply(const Sizes& sz, const Record& r, const CVec& y, int layers = -1);

// STAGE: DEMAP

// Bits per symbol of a modulation code (2, 4, 6, 8).
int mod_bits(int mod);
// TS 38.211 5.1 constellation point of a label (bit 0 first in bits[0]), unit average energy.
CDouble qam_point(int mod, unsigned label);

// Per-layer demapper parameters computed from a header (shadow set).
struct DemapLayer {
  int64_t mg = 0;                 // gain mantissa mG, 0 when G = 0
  int ge = 0;                     // gain exponent gE
  int64_t mu = 0;                 // M, kept for the threshold
};

// Header + LLR scale (unsigned Q8.8) -> LAY per-layer parameters.
std::vector<DemapLayer> demap_params(const Sizes& sz, const Header& h, uint16_t llr_scale);

// Per-layer parameters + x + modulation -> LLRs, layer-major then b0..b(q-1), layers x q values in [-32, 31].
std::vector<int> demap_op(const std::vector<DemapLayer>& params, const CVec& x, int mod, int layers);

// LLR scale of every tenant in mtr_demap, sampled at the header of the first batch of each UL job
// (the job-start flag that the scheduler sets on that batch), and at the first header after rst_n or
// a soft reset. Job ids repeat every sixteen jobs, so they never mark a start.
class DemapScale {
 public:
  explicit DemapScale(const Sizes& sz);
  // Header of a batch of tenant t while committed is the tenant's CFG_LLR_SCALE -> the batch's scale.
  uint16_t batch(int tenant, bool job_start, uint16_t committed);
  void soft_reset(int tenant);

 private:
  std::vector<bool> fresh_;       // no header since rst_n or a soft reset
  std::vector<uint16_t> scale_;
};

// Header + x + modulation + LLR scale -> LLRs of one vector; layers < 0 takes the header's.
std::vector<int> demap(const Sizes& sz, const Header& h, const CVec& x, int mod, uint16_t llr_scale,
                       int layers = -1);

// dm_io_llr word (LLR_VEC_W bits, LLR j in [6j +: 6]).
Bits llr_vector_bits(const Sizes& sz, const std::vector<int>& llrs);

// STAGE: LLR PACKING

struct Beat {
  Bits data;                      // LLR_BEAT_W bits
  bool last = false;
  int user = 0;                   // status on the TLAST beat, zero otherwise
  int dest = 0;                   // tenant
  bool operator==(const Beat& o) const {
    return data == o.data && last == o.last && user == o.user && dest == o.dest;
  }
};

// One job's packet from its accepted LLR vectors: ceil(6N/W) beats for ST_OK, else floor(6N/W) plus a terminating beat.
std::vector<Beat> pack_llrs(const Sizes& sz, int tenant, const std::vector<std::vector<int>>& llrs,
                            int status);

// One packet of a tenant at its soft reset, in packet order.
struct ResetPacket {
  std::vector<Beat> beats;        // the whole packet, as the job's own end gives it
  bool complete = false;          // last beat in the egress partition before the reset, so the job has ended
  size_t presented = 0;           // beats presented on llr_m before the reset, a held one included
};

// What a soft reset leaves of a tenant's packets: llr_m carries every complete packet whole and its
// job keeps the status the packet carries. Any other job ends RESET. Its packet is discarded, or, when
// beats of it were presented, cut after them by one all-zero TLAST beat with ST_RESET.
struct ResetOutcome {
  std::vector<std::vector<Beat>> packets;  // per packet what llr_m carries, empty when nothing
  std::vector<int> status;                 // per packet the status of its completion entry
};
ResetOutcome ul_soft_reset(const Sizes& sz, int tenant, const std::vector<ResetPacket>& packets);

// STAGE: ADMM RECORD AND TILE OPS

// Tiles of the array in tile-op mode (ANT / LAY).
inline int tiles(const Sizes& sz) { return sz.ant / sz.lay; }

// Side slot of an ADMM group: A^-1 as LAY x LAY 12-bit entries and the tile shift.
struct TileSet {
  CMat a;                         // LAY x LAY, entry (i, j) at i * LAY + j
  int tshift = 0;
};

// Side slot words (side_words(sz) of them) of a tile set, entry n = i * LAY + j in bits [24n +: 24].
std::vector<Bits> tile_words(const Sizes& sz, const TileSet& t);
// Tile set from side slot words and the tile shift of the ADMM header.
TileSet tile_set(const Sizes& sz, const std::vector<Bits>& words, int tshift);
// Tile set of an ADMM record (its side words and header).
TileSet tile_set(const Sizes& sz, const Record& r);

// One tile: x = sat16(round(A^-1 u >> tshift)) per part, u and x LAY complex 16-bit values.
CVec tile_apply(const Sizes& sz, const TileSet& t, const CVec& u);
// One tile op: TILES u vectors -> TILES x vectors, and the adm_ap_u / ap_adm_x bit layout (tile 0 low).
std::vector<CVec> tile_op(const Sizes& sz, const TileSet& t, const std::vector<CVec>& u);
Bits tile_vector_bits(const Sizes& sz, const std::vector<CVec>& v);

// Box half-width B in Q3.12 of a modulation (2896, 3886, 4424, 4712).
int64_t admm_box(int mod);

// ADMM iterations of one vector from its matched-filter output m (LAY, u scale).
struct AdmmTrace {
  std::vector<CVec> u;            // u_i of iterations 1..K, what each tile op gets
  std::vector<CVec> x;            // x_i, the tile op results
  std::vector<CVec> lambda;       // lambda_i of iterations 1..K-1
  std::vector<CVec> d;            // d_i of iterations 1..K-1
  CVec out;                       // clip(x_K), the final vector to the demapper
};

AdmmTrace admm_iterate(const Sizes& sz, const TileSet& t, const CVec& m, int64_t beta, int mod, int iterations);

// Steps of one iteration, for a testbench that supplies its own tile results.
// Penalty: u = sat16(m + round(beta d >> 22)).
CVec admm_penalty(const CVec& m, const CVec& d, int64_t beta);
// Box and multiplier (i < K): lambda and d from x and the previous lambda, in place.
void admm_update(const CVec& x, int mod, CVec& lambda, CVec& d);
// Output (i = K): clip(x).
CVec admm_final(const CVec& x, int mod);

// Full ADMM detection of one antenna vector with an ADMM record: matched filter, K iterations, final x.
CVec admm_detect(const Sizes& sz, const Record& r, const CVec& y, int mod, int iterations, int layers = -1);

// Side slot address of slot index s in a bank of G groups based at base: base + REC_WORDS G + TREC_WORDS s,
// modulo the cmem depth.
int admm_side_addr(const Sizes& sz, int base, int groups, int slot);

// STAGE: ZF PRECODER

// Fixed-point alpha = L sigma^2 / P through the reciprocal unit, in LSB^2 of the estimates.
uint32_t zf_alpha_fixed(int layers, uint32_t sigma2, uint32_t power);

// Intermediate values of the ZF coefficient step, for unit tests.
struct ZfScale {
  int sn = 0;                     // norm shift sN
  uint64_t nf = 0;                // NF
  MantExp r1, r2;                 // rsqrt of NF and of Pw
  int64_t s = 0;
  int64_t gm = 0;
  int bf = 0, sf = 0, bg = 0;
  int shift = 0, z = 0;
};

// ZF record (and its scale values) from the ldl output of a group built with alpha in place of rho.
Record zf_record(const Sizes& sz, const LdlOut& l, const CMat& h, int layers, unsigned mask, uint32_t power,
                 ZfScale* scale = nullptr);

// STAGE: DOWNLINK

// 64 x 16 op: antenna vector (ANT, 16-bit) from a layer vector (LAY, Q3.12) and a ZF record.
CVec dl_apply(const Sizes& sz, const Record& r, const CVec& s, int layers);

// Gain of tenant and antenna from the configuration (DL_GAIN_a, reset value 0x00004000).
uint32_t dl_gain(const TenantCfg& cfg, int antenna);

// One antenna through the gain: {zQ, zI} as on dlo_io_vec and the clip flag.
struct DlSample {
  uint32_t z = 0;
  bool clip = false;
};

// Gain, round and saturate of one antenna sample {yQ, yI} with the gain {gQ, gI}.
DlSample dl_scale(uint32_t y, uint32_t gain);

// mtr_dlout state of every tenant: clip counters and power sums.
class DlOut {
 public:
  explicit DlOut(const Sizes& sz);

  struct Result {
    CVec z;                       // scaled antenna vector
    std::vector<bool> clip;       // per antenna, rI or rQ outside 16 bits
    bool any_clip = false;        // dlo_csr_clip pulse
    bool report = false;          // dlo_csr_report pulse
  };

  // One vector of tenant t and job jid, job_start on the first vector of the job's first batch;
  // counted is false while t is in soft reset.
  Result step(int tenant, int jid, bool job_start, bool last_of_job, const CVec& y,
              const std::vector<uint32_t>& gains, bool counted = true);
  // The same for a vector already scaled by dl_scale (one sample per antenna), counted.
  void vector(int tenant, int jid, bool job_start, bool last_of_job, const std::vector<DlSample>& out);
  // Soft reset of a tenant: the running sum restarts.
  void soft_reset(int tenant);
  // DL_CLIP_a read, which clears the counter.
  uint32_t read_clip(int tenant, int antenna);
  uint32_t clip(int tenant, int antenna) const { return clips_[tenant][antenna]; }
  uint32_t power(int tenant, int antenna) const { return power_[tenant][antenna]; }
  int report_jid(int tenant) const { return report_jid_[tenant]; }
  uint32_t reports(int tenant) const { return reports_[tenant]; }
  // DL_REPORT {reports[15:0], 12'b0, jid[3:0]}
  uint32_t report_register(int tenant) const { return (reports_[tenant] << 16) | (report_jid_[tenant] & 0xFu); }

 private:
  bool count(int tenant, int jid, bool job_start, bool last_of_job, const CVec& z, const std::vector<bool>& clip);

  Sizes sz_;
  std::vector<std::vector<uint32_t>> clips_;
  std::vector<std::vector<uint64_t>> sum_;
  std::vector<std::vector<uint32_t>> power_;
  std::vector<bool> restart_;     // after rst_n, a latch or a soft reset
  std::vector<int> report_jid_;
  std::vector<uint32_t> reports_;
};

using DlOutState = DlOut;

// Committed gains of every tenant in mtr_dlout. A commit at a slot strobe only marks the gains
// pending, and the first vector of the tenant's next DL job copies the shadow gains of its cycle.
class DlGains {
 public:
  explicit DlGains(const Sizes& sz);
  // Slot strobe that commits the tenant's page.
  void commit(int tenant);
  // First vector of a batch of tenant t, job_start on the first batch of a job, with the shadow
  // DL_GAIN_a of that cycle (shadow.dl_gain) -> the gains of the batch, which every batch of the job gets.
  std::vector<uint32_t> first_vector(int tenant, bool job_start, const TenantCfg& shadow);
  // Soft reset: the next vector starts a job, and a pending copy stays pending.
  void soft_reset(int tenant);
  bool pending(int tenant) const { return pending_[tenant]; }
  const std::vector<uint32_t>& committed(int tenant) const { return gains_[tenant]; }

 private:
  Sizes sz_;
  std::vector<std::vector<uint32_t>> gains_;
  std::vector<bool> pending_;
  std::vector<bool> fresh_;       // no DL vector since rst_n or a soft reset
};

// Gains as a configuration for dl_job: cfg with dl_gain replaced.
TenantCfg with_gains(const TenantCfg& cfg, const std::vector<uint32_t>& gains);

// Gain, round and saturate of one vector without state: z and the clip flag per antenna.
CVec dl_scale(const Sizes& sz, const CVec& y, const std::vector<uint32_t>& gains, std::vector<bool>* clip = nullptr);

// STAGE: SCHEDULING

// Completion entry word {valid, info, type, status, tag}.
uint32_t completion_entry(int tag, int status, int type, int info);

// Error-log entry word {valid, info[14:0], tag, src, code}.
uint32_t error_entry(int src, int code, int tag, int info);

// Groups of a job over its PRB range with the tenant's bundle.
int job_groups(const Desc& d, const TenantCfg& cfg);

// Batches of a data job as vector counts, in issue order.
std::vector<int> job_batches(const Desc& d, const TenantCfg& cfg);

// Prefetch time: P_M = REC_WORDS + 1 for MMSE and ZF, P_A = P_M + SIDE_WORDS for ADMM.
int prefetch_cycles(const Sizes& sz, int kind);

// Side-area inverse slot size ceil(3 LAY / 8).
int side_words(const Sizes& sz);

// Array-cycle cost of a data job against R_T, the batch cost plus the drain term (drain turn
// section). An AUTO job is costed with cfg.admm_budget, which the caller sets to the job's b*
// (AutoBudgets) where banks or other AUTO jobs of the tenant are live.
uint32_t job_cost(const Sizes& sz, const Desc& d, const TenantCfg& cfg);

// ADMM budgets of one tenant's AUTO jobs. A data job is costed with b*, the largest of its own
// budget, the budget recorded for each AUTO bank being built or held, and the effective budget of
// each queued AUTO EST job. The effective budget of an AUTO EST job is the smaller of its own
// budget and the least b* of the AUTO data jobs admitted after it that have not bound a bank. It
// can only fall while the job waits, and it is fixed when the job claims its bank. Jobs are named
// by the caller's keys, which rise in admission order.
class AutoBudgets {
 public:
  int data_budget(int own) const;       // b* of a data job pushed now
  int est_budget(int key) const;        // effective budget of an EST job now, -1 when unknown
  int admit_data(int key, int own);     // admitted AUTO data job, returns its b*
  int admit_est(int key, int own);      // admitted AUTO EST job, returns its effective budget
  void bound(int key);                  // the data job bound a bank or ended without one
  int est_claimed(int key, int bank);   // an EST job claimed bank, which records its effective budget if AUTO
  void est_ended(int key);              // the EST job ended (its bank keeps its record)
  void bank_released(int bank);         // the bank is neither built nor held any more
  void reset();                         // soft reset of the tenant
  int data_of(int key) const;           // b* kept for an admitted data job, -1 when unknown
  int est_of(int key) const;            // effective budget of an EST job, fixed at its claim, -1 when unknown

 private:
  std::map<int, int> unbound_;          // data jobs not yet bound, by key, b*
  std::map<int, int> queued_;           // EST jobs that have not claimed, by key, own budget
  std::map<int, int> data_all_;
  std::map<int, int> claimed_;          // effective budget of every claimed EST job
  int bank_[2] = {-1, -1};              // recorded budget of each bank, -1 when not AUTO or released
};

// Cmem words a bank of this EST job needs.
int bank_words(const Sizes& sz, const Desc& d, const TenantCfg& cfg);

// Admission state of one tenant that a push is checked against.
struct AdmitState {
  bool in_reset = false;          // csr_ten_rst or csr_ten_in_rst during the push
  int queued = 0;                 // descriptors in the queue
  int unpopped = 0;               // admitted jobs not yet popped from the completion queue
  int64_t index = 0;              // free-running symbol index
  int slot = 255;                 // slot counter, 255 after reset
  int sym = 13;                   // symbol counter, 13 after reset
  std::map<int64_t, uint32_t> charge;  // array cycles charged per symbol interval
  std::map<int64_t, int> groups;       // EST groups charged per target slot (index of its symbol 0)
  AutoBudgets autos;                   // AUTO budgets, jobs keyed by their admission count
  int admitted = 0;                    // pushes admitted so far
  int last_budget = -1;                // b* or effective budget of the last admitted AUTO job

  void strobe(bool slot_stb);     // one sym_stb, with or without slot_stb
};

// Settings a job takes at its push and keeps to its end.
struct JobSettings {
  int nprb = 273;
  int bundle = 1;
  unsigned kinds = 0x1;
  int admm_budget = 0;
  uint16_t ul_deadline = 11400;   // UL deadline of the job
  uint16_t dl_lead = 0;           // lead of a DL or EST job: cost interval, lead points, deadline
};

// Sample of the committed settings at a push. A push whose instant falls in a committing strobe
// cycle takes the old committed values, one in the cycle after takes the new ones.
JobSettings push_settings(const TenantCfg& committed);

// Deadline instants in cycles, from the cycles of the strobes that define them. The deadline flag
// is registered, so the scheduler acts one cycle after the instant.
// UL: first cycle in which more than the job's ul_deadline cycles have elapsed since the strobe of t.
uint64_t ul_deadline_cycle(uint64_t strobe_of_target, const JobSettings& job);
// L(x): first cycle in which the lead point of index x has passed, from the strobe of x - 1 and the
// strobe of x (0 when it lies in the future and is not known).
uint64_t lead_point_cycle(uint64_t strobe_before, uint64_t strobe_of_x, const JobSettings& job, uint16_t sym_cycles);
// Symbol interval a DL job is charged to, from its target index.
int64_t dl_charge_interval(int64_t target, const JobSettings& job, uint16_t sym_cycles);

// Target symbol index of a descriptor at the state's current time (EST: symbol 0 of its slot).
int64_t target_index(const Desc& d, const AdmitState& st);

// Push validation and admission -> VE_ code (VE_NONE when admitted); charges st when admitted.
int validate_push(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const HostCfg& host,
                  AdmitState& st);

// Record address of group g (absolute group on the bundle grid) in a bank based at bank_base.
int record_addr(const Sizes& sz, int bank_base, const Desc& bank_job, const TenantCfg& cfg, int g);

// One batch of a data job.
struct Batch {
  int group = 0;                  // absolute group on the carrier's bundle grid
  int first_vec = 0;              // first vector index in the job
  int nvec = 0;                   // v
};

// Batches of a data job in issue order.
std::vector<Batch> job_batch_list(const Desc& d, const TenantCfg& cfg);

// SCHEDULER TIMING (top-level checks)

// SPAN, the most array cycles from a batch's first op to the next batch's first op.
int span_cycles(const Sizes& sz);
// Tile ops of an ADMM batch of v vectors at K iterations, K v / TILES.
uint32_t tile_cycles(const Sizes& sz, int v, int iter);
// Tile term t(v) = K max(v / TILES, TILE_RT), the array cycles an ADMM batch holds with its tile
// ops, because mtr_admm iterates one batch at a time and an op of iteration i + 1 is ready
// TILE_RT cycles after the same op of iteration i.
uint32_t tile_term(const Sizes& sz, int v, int iter);
// T_B, the tile terms of the batches of one whole group of the tenant's bundle.
uint32_t group_tile_term(const Sizes& sz, const TenantCfg& cfg, int iter);
// Batch cost max(v, SPAN) + t(v) for an ADMM record, max(v, SPAN) otherwise.
uint32_t batch_cost(const Sizes& sz, int kind, int v, int iter);

// TURN = max(48, P_A + 8) of the arbiter with turns in batches.
int turn_cycles(const Sizes& sz);
// Wait bound of any tenant whose credit stays above -Q_T, for any reservations within the default
// SYM_CYCLES: the last row of the arbitration section's table (other quanta of 11,400 >> QSHIFT in
// all, TEN - 1 others), A0 = 2 TEN TILE_MAX under ADMM or AUTO load and zero otherwise, one strobe.
uint32_t reserved_wait_bound(const Sizes& sz, bool admm_load);
// From a batch ready to its first op: one cycle to the offer, the wait, and BATCH_HOLD.
uint32_t first_op_bound(const Sizes& sz, bool admm_load);

// Cycles from the last op of an MMSE batch to the beat holding its last LLRs on an idle llr_m
// (18 to dm_io_valid, 21 to the egress commit).
constexpr uint32_t kResultLatency = 25;

// X, the array cycles of an interval that no batch chosen in it is charged for: 2 BATCH_HOLD, plus
// 3 TILE_MAX TEN when any tenant runs ADMM or AUTO (two ADMM slots carried in and one late AUTO
// charge per tenant), 1,248 at the full size and 2,400 at 8 antennas and 4 layers.
uint32_t uncharged_bound(const Sizes& sz, bool admm_load);
// Least charge of a tenant with a ready batch in every cycle of an interval of at least
// the sum of the reservations: R_T - max(C_T - 1, X), C_T its largest batch cost offered.
uint32_t reserved_share_floor(const Sizes& sz, uint32_t rsv, uint32_t largest_cost, bool admm_load);

// INGRESS BACKLOG AND TURNS

// Quantum of tenant t among the enabled tenants' RATE values (1/256 vectors per cycle):
// ceil(RATE_t x n x TURN / (48 x 256)) while the rates sum to at most 200, and one otherwise.
int quantum(const Sizes& sz, const std::vector<int>& rates, size_t t);
// W_T = (2 + sum of Q_u over the other tenants) x TURN + tile, the wait bound with turn quanta.
uint32_t turn_wait_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, uint32_t tile);
// A = TILE_MAX (2 TEN + sum of Q_u over the other tenants), the most tile-op cycles in the wait of
// tenant t: two ADMM slots per tenant and every batch chosen in the wait, TILE_MAX cycles each.
uint32_t tile_wait_allowance(const Sizes& sz, const std::vector<int>& quanta, size_t t);
// BACKLOG_CYCLES that also covers the tile-op time of the configuration,
// (2 + sum of Q) x TURN + TILE_MAX (2 n + sum of Q).
int tile_backlog_window(const Sizes& sz, const std::vector<int>& quanta);
// Ring entries the host page requires, 96 + ceil(RATE x window / 256).
int ring_entries(int rate, int window);
// B_T = 2 x 48 + r_T x (W_T + TURN) + 48, the ring occupancy bound of a tenant whose round
// condition holds, plus growth vectors for tile ops that the round condition does not count.
double ring_bound(const Sizes& sz, int rate, uint32_t wait, double growth);

// TURN CREDIT CONSTANTS

constexpr int kQShift = 5;                // quantum shift of RSV
constexpr int kRaiseMax = 8;              // largest round-end shift
constexpr int kCreditBits = 12;           // signed turn credit

// Full-op term of a batch's cost, max(48, SPAN).
int batch_hold(const Sizes& sz);
// Tile ops of a 48-vector batch at K = 8, 8 x 48 / TILES.
int tile_max(const Sizes& sz);
// C_MAX = BATCH_HOLD + TILE_MAX, the largest cost of one batch (144, 240 at 8 x 4).
int cost_max(const Sizes& sz);
// Ring check terms RING_FIX = 4 x 48 and RING_HOLD = 2 x BATCH_HOLD.
int ring_fix(const Sizes& sz);
int ring_hold(const Sizes& sz);

// Q_T = max(1, RSV >> QSHIFT) array cycles.
int turn_quantum(int rsv);
// True when a round end can cap the raise of a requester of quantum q_t whose batches charge up to
// charge cycles: its debt reaches 2 Q_T only when 2 Q_T < charge.
bool raise_can_cap(int q_t, int charge);
// Share factor of a tenant on the host page: 2 when a round end can cap its raise at one cycle per
// vector (2 Q_T < BATCH_HOLD), else 1. The share check is RATE x SQ x factor <= 256 Q_T.
int share_factor(const Sizes& sz, int q_t);

// HOST PAGE

// Per-tenant host registers, in address order from CMEM_BASE at 0x040 + 0x40 t.
enum HostReg : int {
  HREG_CMEM_BASE = 0,
  HREG_CMEM_LIMIT = 1,
  HREG_AING_BASE = 2,
  HREG_AING_SIZE = 3,
  HREG_LING_BASE = 4,
  HREG_LING_SIZE = 5,
  HREG_EGR_BASE = 6,
  HREG_EGR_SIZE = 7,
  HREG_RSV = 8,
  HREG_FBUD = 9,
  HREG_RATE = 10
};

// Host-page registers of one tenant, whether it counts (enabled, or live with an admitted job
// whose completion entry is not yet written) and whether its egress is busy.
struct HostTenant {
  bool enabled = false;
  bool live = false;
  bool egr_busy = false;          // a beat, open packet or owed RESET beat not yet sent on llr_m
  int rsv = 0;
  int rate = 0;
  int aing_base = 0, aing_size = 0;
  int ling_base = 0, ling_size = 0;
  int egr_base = 0, egr_size = 0;
  int cmem_base = 0, cmem_limit = 0;

  bool counted() const { return enabled || live; }
  // In the egress overlap rule, as a tenant whose partition others must not share
  bool holds_egress() const { return counted() || egr_busy; }
};

struct HostVerdict {
  bool ok = true;
  std::string why;                // first failing check, empty when accepted
};

// Accept or refuse the state after a host write: partitions, EGR_SIZE, RSV sum, share and ring checks
// for every enabled tenant against the counted tenants, and the egress overlap against the tenants
// that are counted or egress busy.
HostVerdict host_check(const Sizes& sz, const std::vector<HostTenant>& after_write, int sym_cycles);

// A write of host register reg of this tenant is refused: every register while it is counted,
// and EGR_BASE, EGR_SIZE and RATE also while its egress is busy.
bool host_reg_locked(const HostTenant& h, HostReg reg);

// Quanta of the counted tenants, zero for the others.
std::vector<int> host_quanta(const std::vector<HostTenant>& tenants);

// TEN_STATUS: bit t tenant t counted, bit 8 + t its egress busy.
uint32_t ten_status(const std::vector<HostTenant>& tenants);

// Smallest AING_SIZE and LING_SIZE the ring check accepts for a tenant of quantum q_t among n counted
// tenants whose quanta sum to sum_q: RING_FIX + ceil(RATE (RING_HOLD + 2 (n - 1) TILE_MAX +
// 2 (sum_q - q_t) + (n - 1) (C_MAX - 1)) / 256).
int ring_need(const Sizes& sz, int rate, int q_t, int sum_q, int n);

// Smallest RSV whose quantum passes the share check RATE (Q + sum_q_others) share_factor <= 256 Q, or
// -1 when no quantum does. Zero when a quantum of one passes.
int share_rsv_min(const Sizes& sz, int rate, int sum_q_others);

// ARBITRATION BOUNDS

// Figures of one wait of tenant T, taken at its first cycle c0 (the first cycle in which T offers in
// the class being chosen; the wait ends at T's choice c1).
struct WaitStart {
  int credit = 0;                 // k0, T's credit after every event before c0, less t(v) of
                                  // T's chosen AUTO batch whose prefetch has not reported
  uint64_t tile_ops = 0;          // A0, tile ops not yet issued of every batch holding an ADMM slot
  int strobes = 0;                // N, sym_stb in c0 .. c1 - 1
  std::vector<bool> chosen;       // tenants chosen in the wait; empty counts every other counted tenant
};

// Round ends T needs from its credit k0: 0 when k0 > 0, else the smallest D with k0 + D Q_T > 0.
int wait_round_ends(int credit, int q_t);

// c1 - c0 <= 2 BATCH_HOLD + A0 + sum over u != T of ((D + 1) Q_u + E (C_MAX - 1)) + N, with E = 1
// when k0 > -Q_T and D + 1 otherwise. quanta holds Q_u of every counted tenant and zero for the
// others (host_quanta), so a tenant that is not counted is left out of the sum.
uint64_t arb_wait_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, const WaitStart& start);

// The largest wait of the arbitration section's table: k0 in (-Q_T, 0] (D = 1), A0 = 2 n TILE_MAX
// for n counted tenants, no strobe (979 for two tenants at 178 at the full size).
uint64_t arb_wait_table(const Sizes& sz, const std::vector<int>& quanta, size_t t);

// The wait at any credit: k0 = -(C_MAX - 1), A0 = 2 n TILE_MAX and one strobe.
uint64_t arb_wait_worst(const Sizes& sz, const std::vector<int>& quanta, size_t t);

// First op of T's chosen batch within BATCH_HOLD cycles of its choice, plus the tile ops issued
// meanwhile, which arb_wait_bound already counts: arb_wait_worst + BATCH_HOLD.
uint64_t arb_first_op_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t);

// INGRESS RING BOUND

// A tenant's own load, for the extra ring of a tenant whose batches cost more than one array cycle
// per vector (microarchitecture, ingress backlog, own extra ring). The default is no extra.
struct OwnLoad {
  double cycles_per_vector = 1.0; // C_T / v_T
  int symbol_vectors = 0;         // N_T, the tenant's vectors of one symbol
  int slot_tile_ops = 0;          // t(v) of a batch of an ADMM bank (two slots), 0 otherwise
  int own_wait = 0;               // cycles a symbol's batches wait on the tenant's own ADMM drains
  int largest_charge = 0;         // C_T of the tenant's costliest batch, 0 for BATCH_HOLD
  int other_tile_ops = 0;         // the other tenants' tile ops per symbol, which stretch those waits
};

// Own load of a tenant running UL jobs like d: C_T / v_T of a full batch for MMSE, ZF and ADMM banks,
// the symbol average for AUTO, and for AUTO one drain wait t(v) + TILE_RT + v per ADMM batch
// of the job (min(G, budget) groups).
OwnLoad own_load(const Sizes& sz, const Desc& d, const TenantCfg& cfg);

// Own extra ring: N_T (1 - 256 Q_T / (RATE (C_T / v_T) SQ f)) when the turns do not carry the tenant's
// cost, plus r 2 slot_tile_ops and r (own_wait + other_tile_ops). f is 2 when a round end can cap the
// tenant's raise (2 Q_T < largest_charge), else 1.
double own_ring_extra(const Sizes& sz, int rate, const std::vector<int>& quanta, size_t t, const OwnLoad& own);

// Ring occupancy bound of tenant t on either ring at its RATE among the counted quanta:
// RING_FIX + r (RING_HOLD + 2 (n - 1) TILE_MAX + 2 (SQ - Q_T) + (n - 1)(C_MAX - 1)), r = RATE / 256,
// plus the tenant's own extra ring. The host page's check is ceil of the first part.
double ring_peak_bound(const Sizes& sz, int rate, const std::vector<int>& quanta, size_t t,
                       const OwnLoad& own = OwnLoad());

// TURN CREDIT ARBITER (cycle level)

// Prefetch report of a tenant's AUTO batch in one cycle.
enum AutoReport : int { AUTO_NONE = 0, AUTO_MMSE = 1, AUTO_ADMM = 2 };

// Next batch of one tenant in a cycle, before it is registered as an offer.
struct ArbCandidate {
  bool valid = false;             // a batch is ready
  int kind = KIND_MMSE;           // bank kind (KIND_ZF for a DL batch)
  int nvec = 48;                  // v
  int iter = 1;                   // K of an ADMM or AUTO batch
  bool drain = false;             // a drain turn of nvec vectors, charged nvec
};

// Inputs of one cycle, one entry per tenant in each vector.
struct ArbInputs {
  std::vector<ArbCandidate> candidate;
  std::vector<int> auto_report;   // AutoReport of the tenant's pending AUTO batch
  std::vector<bool> withhold;     // abort or soft reset: no offer registered this cycle
  bool sym_stb = false;
  bool choice_point = false;      // the array can take the next batch this cycle
};

// Choice made in one cycle.
struct ArbChoice {
  int tenant = -1;                // -1 when no choice was made
  bool reserved = false;
  bool round_end = false;
  int shift = 0;                  // s of the round end
  int charge = 0;                 // credit charge at the choice
  bool drain = false;             // the choice is a drain turn
};

// Interval deficits, turn credits, round robin and round ends of the batch arbiter, one call per cycle.
// Offers are registered: a candidate given in cycle c is chosen from in cycle c + 1. A credit event
// of cycle c (charge, raise) shows in credit() from cycle c + 2, after the call for c + 1.
class TurnArbiter {
 public:
  // State after rst_n (credits zero, holder TEN - 1) and a host write of every non-zero RSV.
  TurnArbiter(const Sizes& sz, const std::vector<int>& rsv);

  ArbChoice cycle(const ArbInputs& in);

  // RSV write: the quantum follows it and a changed quantum restarts the credit at Q_T.
  void set_rsv(int t, int rsv);

  int credit(int t) const { return credit_[t]; }
  // Credit after every event so far, including the one not yet written.
  int settled_credit(int t) const;
  // Tile ops of the tenant's chosen AUTO batch whose prefetch has not reported, 0 when none.
  int auto_pending(int t) const { return pending_[t].valid ? pending_[t].tile : 0; }
  int deficit(int t) const { return deficit_[t]; }
  int quantum(int t) const { return quantum_[t]; }
  int holder() const { return holder_; }
  bool offered(int t) const { return offer_[t].valid; }
  bool offered_reserved(int t) const { return offer_[t].reserved; }
  // Credit charged since the last round end, and the most between two round ends so far.
  int64_t charged_in_round(int t) const { return round_charge_[t]; }
  int64_t most_in_round(int t) const { return round_most_[t]; }
  uint64_t cycles() const { return now_; }
  uint64_t round_ends() const { return round_ends_; }

 private:
  struct Offer {
    bool valid = false;
    bool reserved = false;
    int kind = KIND_MMSE;
    int hold = 0;                 // max(v, SPAN)
    int tile = 0;                 // t(v)
    bool drain = false;
  };
  struct Pending {
    bool valid = false;           // AUTO batch waiting for its record kind
    bool reserved = false;
    int tile = 0;
  };

  void charge(int t, int amount);

  Sizes sz_;
  int ten_ = 0;
  std::vector<int> rsv_, quantum_, credit_, deficit_;
  std::vector<Offer> offer_;
  std::vector<Pending> pending_;
  std::vector<int64_t> round_charge_, round_most_;
  std::vector<int> event_charge_; // credit charges of the cycle before, written this cycle
  std::vector<int> charge_now_;   // credit charges of the current cycle
  int event_raise_ = -1;          // round-end shift of the cycle before, -1 without a round end
  int holder_ = 0;
  uint64_t now_ = 0;
  uint64_t round_ends_ = 0;
};

// Port-level allowances that the wait bound leaves out.
struct LatencyAllowance {
  uint32_t wait = 0;              // first op of a ready batch issued, cycles, when quanta is empty
  uint32_t pipe = kResultLatency; // last op of an MMSE batch to its last beat on an idle llr_m
  uint32_t beat_cycles = 1;       // llr_m cycles per beat of the tenant (tenants sharing llr_m)
  std::vector<int> quanta;        // counted quanta (host_quanta); when set, the wait is arb_first_op_bound
  size_t tenant = 0;              // the job's tenant, with quanta
};

// Latest cycle of every batch of an UL job, from the accept cycle of each of its vectors.
// Only MMSE jobs have a fixed result latency; ADMM and AUTO jobs stop the program.
struct BatchBound {
  int first_vec = 0;
  int nvec = 0;
  uint64_t ready = 0;             // accept cycle of the batch's last vector
  uint64_t issued = 0;            // last op issued at the latest
  int last_beat = 0;              // packet beat that holds the batch's last LLR
  uint64_t out = 0;               // that beat transferred on llr_m at the latest
};

std::vector<BatchBound> ul_latency_bound(const Sizes& sz, const Desc& d, const TenantCfg& cfg,
                                         const std::vector<uint64_t>& vector_cycle,
                                         const LatencyAllowance& allow);

// BANK STATE (one tenant's two banks in the bank table of mtr_sched)

class BankTable {
 public:
  enum State : int { EMPTY = 0, BUILDING = 1, READY = 2 };
  struct Entry {
    int state = EMPTY;
    int tag = 0;                  // slot tag
    int kind = 0, layers = 0, bundle = 0, prb0 = 0, nprb = 0;
    unsigned mask = 0;
    int refs = 0;
  };

  // Bank start in cmem: base, or base + floor((limit - base) / 2).
  static int bank_base(const TenantCfg& cfg, int bank);
  // Claim for an EST job (bank fields from the descriptor and bundle) -> bank index, or -1 when refused.
  int claim(int slot, const Desc& est, int bundle);
  // End of a building bank: ready (sets last) or cancelled (empty).
  void ready(int bank);
  void cancel(int bank);
  // Bind for a data job with target slot -> bank index (refs + 1), or -1 when no bank is a candidate.
  int bind(int slot);
  // Drop one reference.
  void release(int bank);
  // Soft reset: both banks empty.
  void reset();
  // Index of the newer of two ready banks.
  int newer() const;

  Entry bank[2];
  int last = 0;                   // bank that became ready most recently
};

// Activation check of a data job against its bound bank: ST_OK, ST_NOT_READY (no bank) or ST_MALFORMED.
int bind_status(const Desc& d, int job_bundle, const BankTable::Entry* bank);

// JOB LEVEL (harness entry points)

// Bank contents: words relative to the bank base, records then side area.
struct Bank {
  int kind = KIND_MMSE;
  int layers = 16;
  unsigned mask = 0xF;
  int bundle = 1;
  int prb0 = 0;
  int nprb = 0;
  int floored = 0;                // groups that hit the pivot floor
  std::vector<Record> records;    // one per group
  std::vector<Bits> words;        // flattened image relative to the bank base
  std::vector<int> rank;          // user ranking of the job, strongest first
  std::vector<bool> admm;         // per group, built as an ADMM record (ADMM and AUTO banks)
};

// EST job: descriptor + tenant config + H groups (ANT x LAY each, 16-bit) -> bank image.
// cfg is the configuration committed at the EST job start, which every group of the job uses.
// bank_base is the absolute cmem address of the bank, which ADMM headers carry in their slot field.
Bank est_job(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const std::vector<CMat>& h_groups,
             int bank_base = 0);
// The same with a configuration per group (group_cfg[g] for every setting group g reads). A test
// uses it to show what a build that read a setting in the middle of the job would give.
Bank est_job_groups(const Sizes& sz, const Desc& d, const std::vector<TenantCfg>& group_cfg,
                    const std::vector<CMat>& h_groups, int bank_base = 0);

// Expected outcome of one UL job.
struct UlResult {
  std::vector<std::vector<int>> llrs;  // per vector
  std::vector<CVec> x;                 // per vector, Q3.12
  std::vector<Beat> beats;             // llr_m packet
  uint32_t completion = 0;             // completion entry
};

// UL job: descriptor + config + bound bank + the vectors whose LLRs reached the packer -> packet and entry.
// A job that ends at the head of its queue sends no packet; the caller drops beats for it.
// Every batch takes cfg.llr_scale, the scale sampled at the job's first header (DemapScale).
UlResult ul_job(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const Bank& bank,
                const std::vector<CVec>& y, int tenant, int status = ST_OK);

// One dl_ant_m beat: the antenna vector on all four lanes (lane k antennas k ANT/4 and up).
struct DlBeat {
  CVec ant;
  bool last = false;
  int tid = 0;
  int user = 0;                   // {slot[7:0], symbol[3:0]}
  bool operator==(const DlBeat& o) const { return ant == o.ant && last == o.last && tid == o.tid && user == o.user; }
};

// Packet of one DL job from the vectors written to the DL FIFO. ST_OK ends on the last vector; any other
// status adds an all-zero terminating beat, or leaves no beat at all when no vector was written.
std::vector<DlBeat> dl_packet(const Sizes& sz, int tenant, int slot, int sym, const std::vector<CVec>& ant,
                              int status);

// One DL packet of a tenant at its soft reset, in packet order.
struct DlResetPacket {
  std::vector<DlBeat> beats;      // the whole packet, as the job's own end gives it
  bool complete = false;          // TLAST entry in the DL FIFO before the reset, so the job has ended
  int status = ST_OK;             // status the complete packet closed with
  size_t written = 0;             // entries in the DL FIFO before the reset
};

// The DL side of a soft reset: a complete packet leaves whole and its job keeps its status. Any other
// job ends RESET, and its entries already in the FIFO, if any, are followed by one all-zero TLAST entry.
struct DlResetOutcome {
  std::vector<std::vector<DlBeat>> packets;
  std::vector<int> status;
};
DlResetOutcome dl_soft_reset(const Sizes& sz, const std::vector<DlResetPacket>& packets);

// Expected outcome of one DL job.
struct DlResult {
  std::vector<CVec> precoded;     // ap_dl_y per vector
  std::vector<CVec> ant;          // dlo_io_vec per vector, what dl_ant_m carries
  std::vector<uint32_t> power;    // DL_POWER_a latched by the job's last vector, empty when it never came
  std::vector<uint32_t> clips;    // clips per antenna over the job
  std::vector<DlBeat> beats;      // dl_ant_m packet
  uint32_t completion = 0;
};

// DL job: descriptor + config + bound ZF bank + layer vectors -> antenna vectors, report and entry.
// Every batch takes the gains of cfg, the set the job copied or kept at its first vector (DlGains).
DlResult dl_job(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const Bank& bank, const std::vector<CVec>& s,
                int tenant = 0, int status = ST_OK);

// DOUBLE-PRECISION PATH

// Double results of one group: W (LAY x ANT), diag of A^-1, per-layer gain mu and SINR.
struct DoubleFilter {
  DMat w;
  std::vector<double> ainv_diag;
  std::vector<double> gain;
  std::vector<double> sinr;
};

// MMSE W = (H^H H + rho I)^-1 H^H over masked antennas and active layers.
DoubleFilter mmse_double(const Sizes& sz, const DMat& h, unsigned mask, int layers, double rho);
// Regularized ZF P = conj(H) (H^T conj(H) + rho I)^-1 scaled so ||P||_F^2 = power (ANT x LAY).
DMat rzf_double(const Sizes& sz, const DMat& h, unsigned mask, int layers, double rho, double power);
// x = W y in double.
DVec apply_double(const Sizes& sz, const DMat& w, const DVec& y, int layers);
// Max-log LLRs in double (unscaled, noise variance from the filter), layer-major then bit order.
std::vector<double> demap_double(const DVec& x, const DoubleFilter& f, int layers, int mod);

// ADMM AND ZF, DOUBLE PATH

// Half-width of the constellation box of a modulation at unit average energy (largest real part).
double box_radius(int mod);
// Clip both parts of a complex value to [-alpha, alpha].
CDouble box_clip(CDouble v, double alpha);

// Per-group preprocessing of the ADMIN detector: A = H^H H + beta I over active antennas and layers.
struct AdmmDoubleFilter {
  int layers = 0;
  double beta = 0.0;              // penalty, equal to the noise variance rho
  DMat ainv;                      // L x L
  DMat mf;                        // LAY x ANT matched filter H^H, zero on masked antennas and layers >= L
  std::vector<double> ainv_diag;  // g_k = [A^-1]_kk
  std::vector<double> sinr;       // 1 / (beta g_k)
};

AdmmDoubleFilter admm_filter_double(const Sizes& sz, const DMat& h, unsigned mask, int layers, double beta);

// One vector through K iterations of x = A^-1 (yMF + beta (z - lambda)), z = clip(x + lambda),
// lambda = lambda - gamma (z - x), from z = lambda = 0.
struct AdmmDoubleResult {
  DVec out;                       // clip(x_K) when clip_output, else x_K (LAY)
  std::vector<DVec> x;            // x of every iteration before any clip
  std::vector<DVec> z;            // z after every iteration
  std::vector<DVec> lambda;       // lambda after every iteration
};

AdmmDoubleResult admm_double(const Sizes& sz, const AdmmDoubleFilter& f, const DVec& y, int mod, int iterations,
                             double gamma, bool clip_output = true);

// Demapper parameters of an ADMM output for demap_double: unit gain and the SINR 1 / (beta g_k).
DoubleFilter admm_demap_filter(const Sizes& sz, const AdmmDoubleFilter& f);

// ZF regularization alpha = L sigma^2 / P.
double zf_alpha(int layers, double sigma2, double power);
// Antenna vector P s (ANT) of one layer vector s (LAY) through a precoder (ANT x LAY).
DVec precode_double(const Sizes& sz, const DMat& p, const DVec& s, int layers);

// CHANNEL AND RANDOM NUMBERS

// Seeded xoshiro256** generator.
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t next();
  double uniform();               // [0, 1)
  double normal();                // N(0, 1)
  int below(int n);               // [0, n)

 private:
  uint64_t s_[4];
};

// i.i.d. Rayleigh channel, ANT x LAY, each entry CN(0, 1).
DMat rayleigh(Rng& rng, int ant, int lay);
// Scale and round a double matrix to 16-bit complex integers.
CMat quantize16(const DMat& m, double scale);
// Complex Gaussian noise vector with total variance per element.
DVec noise(Rng& rng, int n, double variance);

// SPEC GAPS

// Stops the program: the stage named has no bit-level specification yet.
[[noreturn]] void unspecified(const char* what);

// ADMM DRAIN

constexpr int ADMM_SLOTS = 2;     // ADMM batch slots per tenant

// A tenant's ADMM slot: final vectors not yet sent, the cycle in which it started draining
// (smaller is older), and the tile ops of its batch not yet issued.
struct DrainSlot {
  int left = 0;
  uint64_t since = 0;
  int tile_ops = 0;
};

// Slot (tenant x ADMM_SLOTS + slot) that sends in a free demapper cycle owned by owner (-1 for
// none): the owner's oldest draining slot, else the oldest draining slot of any tenant. Tenants
// with their bit set in reset take no cycle. -1 when nothing drains.
int admm_drain_pick(const std::vector<DrainSlot>& slots, int owner, unsigned reset);
// Net drain count of a tenant: the vectors left in its oldest draining slot less the free cycles
// it owns in flight and the tile ops still to issue of its other slot, zero without a draining
// slot or in reset. aslot gets that slot (0 without).
int admm_drain_count(const std::vector<DrainSlot>& slots, int tenant, int owned, bool reset, int* aslot);

// DRAIN TURNS (interface specification, scheduling, drain turns)

// Drain term E of a data job: the two largest batches of an ADMM job plus every batch followed by a
// smaller one before the last batch, min(12 B min(G, budget), 12 N) for AUTO, zero otherwise.
uint32_t drain_term(const Sizes& sz, const Desc& d, const TenantCfg& cfg);

// What a tenant's drain offer is judged from in one cycle.
struct DrainOfferState {
  int count = 0;                  // adm_sch_drain_cnt of the tenant
  bool in_reset = false;
  bool hold_pending = false;      // a drain turn chosen and not yet ended or dropped
  bool item_now = false;          // an item of the tenant in the issue stage in this cycle
  bool item_before = false;       // the same in the cycle before
  bool batch_ready = false;       // the tenant offers a batch (UL or DL)
  bool judged = true;             // no candidate, or the readiness pipeline has judged it
  bool same_job_free = false;     // candidate of the draining batch's ADMM job with a free slot
  bool room_alone = false;        // only the room test holds the candidate
  bool size_short = false;        // the room test fails even against the whole partition
};

// Length L of the drain turn offered in the next cycle, zero without an offer (rules 1 to 7).
int drain_offer(const DrainOfferState& s);

// DRAIN TURN

constexpr int kTileRt = 12;               // TILE_RT
constexpr int kDrainOffer = 2;            // the count register and the offer register ahead of a turn
constexpr int kHoldToResult = 19;         // a hold's last slot issued to its last vector on dm_io_valid

// Batch part of a job's cost, job_cost less the drain term.
uint32_t job_batch_cost(const Sizes& sz, const Desc& d, const TenantCfg& cfg);

// Pushes of one tenant's jobs, all charged to one interval, in push order against R_T = cfg.rsv.
struct IntervalAdmission {
  std::vector<bool> admitted;
  std::vector<uint32_t> cost;     // job_cost of every job
  uint32_t charge = 0;            // cost of the admitted jobs
};
IntervalAdmission admit_interval(const Sizes& sz, const TenantCfg& cfg, const std::vector<Desc>& jobs);
// Largest PRB count of a job like d (same prb0) that R_T = cfg.rsv admits alone, 0 when none.
int admitted_prbs(const Sizes& sz, const Desc& d, const TenantCfg& cfg);
// Smallest RSV that admits one job like d per interval.
uint32_t drain_rsv_min(const Sizes& sz, const Desc& d, const TenantCfg& cfg);

// Drain bound of the scheduling section: a drain turn of L vectors offered by tenant t in the class
// being chosen from cycle c0 to its choice has its hold's last slot issued by c0 + W + L, W the
// right side of the wait bound taken with the figures of c0 (arb_wait_bound).
uint64_t drain_hold_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, const WaitStart& start,
                          int vectors);
// From c0 to the drained slot's last vector on dm_io_valid at any credit: W at k0 = -(C_MAX - 1),
// A0 = 2 n TILE_MAX and one strobe, plus L and kHoldToResult.
uint64_t drain_turn_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, int vectors);
// From a draining slot's last tile op: TILE_RT + 2 to its count, kDrainOffer and drain_turn_bound.
uint64_t drain_wait_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, int vectors);
// From the job's last tile op to its last vector on dm_io_valid: TILE_RT + 2 and two drain bounds,
// each with kDrainOffer, one for each of the last two batches (vectors of the older first).
uint64_t job_end_drain_bound(const Sizes& sz, const std::vector<int>& quanta, size_t t, int older, int last);

// Array cycles of a tenant's tile ops in one symbol: the tile terms t(v) of its batches for ADMM,
// min(G, budget) T_B for AUTO, zero otherwise.
uint32_t symbol_tile_ops(const Sizes& sz, const Desc& d, const TenantCfg& cfg);

// One tenant of a load mix: its job of one symbol, its configuration (RSV, RATE, budget) and whether
// it counts on the host page.
struct TenantLoad {
  Desc job;
  TenantCfg cfg;
};

// Ring load of tenant t of a mix with drain turns: own_load with the drain term E in C_T (spread over
// the job's batches for ADMM, in the symbol average for AUTO), and for a tenant whose batches wait on
// its own drains (AUTO) the other tenants' tile ops per symbol in other_tile_ops.
OwnLoad drain_ring_load(const Sizes& sz, const std::vector<TenantLoad>& mix, size_t t);

// Ring peak bound of tenant t of the mix on either ring: ring_peak_bound with drain_ring_load.
double drain_ring_peak(const Sizes& sz, const std::vector<TenantLoad>& mix, size_t t);

// One row of the examples of the ring bound.
struct RingRow {
  std::vector<uint32_t> cost;     // job_cost per tenant
  std::vector<int> quanta;
  std::vector<int64_t> share;     // RATE x SQ x share_factor per tenant, against 256 Q
  std::vector<int> ring;          // host page ring need
  std::vector<int> peak;          // ceil(drain_ring_peak), with the own extra
  bool admitted = true;           // every job fits its RSV and the RSV sum fits SYM_CYCLES
  bool share_ok = true;
  int ring_sum = 0, peak_sum = 0;
};
RingRow ring_row(const Sizes& sz, const std::vector<TenantLoad>& mix, int sym_cycles = 11400);
}  // namespace mtr
