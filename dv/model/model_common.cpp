#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "mtr_model.h"

namespace mtr {

Sizes full_sizes() { return Sizes{64, 16, 4}; }
Sizes layout_sizes() { return Sizes{8, 4, 4}; }

[[noreturn]] void unspecified(const char* what) {
  std::fprintf(stderr, "mtr model: %s has no bit-level specification yet\n", what);
  std::fflush(stderr);
  std::abort();
}

// BITS

uint64_t Bits::get(int lsb, int w) const {
  if (lsb >= width || w <= 0) return 0;
  if (lsb + w > width) w = width - lsb;
  const int idx = lsb >> 6;
  const int off = lsb & 63;
  uint64_t value = limb[idx] >> off;
  if (off + w > 64 && idx + 1 < static_cast<int>(limb.size())) value |= limb[idx + 1] << (64 - off);
  return w >= 64 ? value : value & ((1ULL << w) - 1);
}

int64_t Bits::get_signed(int lsb, int w) const {
  uint64_t value = get(lsb, w);
  if (w < 64 && ((value >> (w - 1)) & 1ULL)) value |= ~0ULL << w;
  return static_cast<int64_t>(value);
}

void Bits::set(int lsb, int w, uint64_t value) {
  if (lsb >= width || w <= 0) return;
  if (lsb + w > width) w = width - lsb;
  const uint64_t mask = w >= 64 ? ~0ULL : (1ULL << w) - 1;
  value &= mask;
  const int idx = lsb >> 6;
  const int off = lsb & 63;
  limb[idx] = (limb[idx] & ~(mask << off)) | (value << off);
  if (off + w > 64) {
    const int hi = off + w - 64;
    const uint64_t hmask = (1ULL << hi) - 1;
    limb[idx + 1] = (limb[idx + 1] & ~hmask) | (value >> (64 - off));
  }
}

std::string Bits::hex() const {
  std::string s;
  int digits = (width + 3) / 4;
  for (int d = digits - 1; d >= 0; --d) s += "0123456789abcdef"[get(4 * d, 4)];
  return s;
}

// ARITHMETIC HELPERS

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

int64_t saturate(int64_t value, int bits) {
  int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  int64_t lo = -(int64_t(1) << (bits - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

Bits pack_cvec16(const CVec& v) {
  Bits b(32 * static_cast<int>(v.size()));
  for (size_t i = 0; i < v.size(); ++i) {
    b.set(32 * i, 16, static_cast<uint64_t>(v[i].re));
    b.set(32 * i + 16, 16, static_cast<uint64_t>(v[i].im));
  }
  return b;
}

CVec unpack_cvec16(const Bits& b, int n) {
  CVec v(n);
  for (int i = 0; i < n; ++i) {
    v[i].re = b.get_signed(32 * i, 16);
    v[i].im = b.get_signed(32 * i + 16, 16);
  }
  return v;
}

// DESCRIPTORS

std::array<uint32_t, 3> Desc::pack() const {
  std::array<uint32_t, 3> w{};
  w[0] = (uint32_t(type) & 3u) | ((uint32_t(tag) & 0xFFu) << 8) | ((uint32_t(slot) & 0xFFu) << 16) |
         ((uint32_t(sym) & 0xFu) << 24);
  w[1] = (uint32_t(prb0) & 0x1FFu) | ((uint32_t(nprb) & 0x1FFu) << 16);
  w[2] = (mask & 0xFu) | ((uint32_t(layers) & 0x1Fu) << 8) | ((uint32_t(kind) & 3u) << 16) |
         ((uint32_t(mod) & 3u) << 20) | ((uint32_t(iter) & 0xFu) << 24);
  return w;
}

Desc Desc::unpack(uint32_t desc0, uint32_t desc1, uint32_t desc2) {
  Desc d;
  d.type = desc0 & 3u;
  d.tag = (desc0 >> 8) & 0xFFu;
  d.slot = (desc0 >> 16) & 0xFFu;
  d.sym = (desc0 >> 24) & 0xFu;
  d.prb0 = desc1 & 0x1FFu;
  d.nprb = (desc1 >> 16) & 0x1FFu;
  d.mask = desc2 & 0xFu;
  d.layers = (desc2 >> 8) & 0x1Fu;
  d.kind = (desc2 >> 16) & 3u;
  d.mod = (desc2 >> 20) & 3u;
  d.iter = (desc2 >> 24) & 0xFu;
  return d;
}

uint32_t error_entry(int src, int code, int tag, int info) {
  return (1u << 31) | ((uint32_t(info) & 0x7FFFu) << 16) | ((uint32_t(tag) & 0xFFu) << 8) |
         ((uint32_t(src) & 0xFu) << 4) | (uint32_t(code) & 0xFu);
}

// RANDOM NUMBERS AND CHANNELS

static uint64_t splitmix(uint64_t& x) {
  uint64_t z = (x += 0x9E3779B97F4A7C15ULL);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static inline uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

Rng::Rng(uint64_t seed) {
  for (auto& s : s_) s = splitmix(seed);
}

uint64_t Rng::next() {
  uint64_t result = rotl(s_[1] * 5, 7) * 9;
  uint64_t t = s_[1] << 17;
  s_[2] ^= s_[0];
  s_[3] ^= s_[1];
  s_[1] ^= s_[2];
  s_[0] ^= s_[3];
  s_[2] ^= t;
  s_[3] = rotl(s_[3], 45);
  return result;
}

double Rng::uniform() { return (next() >> 11) * 0x1.0p-53; }

double Rng::normal() {
  double u1 = uniform();
  double u2 = uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

int Rng::below(int n) { return static_cast<int>(next() % static_cast<uint64_t>(n)); }

DMat rayleigh(Rng& rng, int ant, int lay) {
  DMat h(static_cast<size_t>(ant) * lay);
  const double s = std::sqrt(0.5);
  for (auto& e : h) {
    double re = rng.normal();
    double im = rng.normal();
    e = CDouble(s * re, s * im);
  }
  return h;
}

CMat quantize16(const DMat& m, double scale) {
  CMat q(m.size());
  for (size_t i = 0; i < m.size(); ++i) {
    q[i].re = saturate(std::llround(m[i].real() * scale), 16);
    q[i].im = saturate(std::llround(m[i].imag() * scale), 16);
  }
  return q;
}

DVec noise(Rng& rng, int n, double variance) {
  DVec v(n);
  const double s = std::sqrt(variance / 2.0);
  for (auto& e : v) {
    double re = rng.normal();
    double im = rng.normal();
    e = CDouble(s * re, s * im);
  }
  return v;
}

// CONSTELLATION

int mod_bits(int mod) { return 2 * (mod + 1); }

// TS 38.211 clause 5.1.3 to 5.1.6: nested 1 - 2b amplitudes on I (even bits) and Q (odd bits).
CDouble qam_point(int mod, unsigned label) {
  const int m = mod_bits(mod);
  auto b = [&](int i) { return static_cast<double>((label >> i) & 1u); };
  auto axis = [&](int first) {
    const int levels = m / 2;
    double a = 1 - 2 * b(first + 2 * (levels - 1));
    for (int k = levels - 2; k >= 0; --k) {
      double amp = static_cast<double>(1 << (levels - 1 - k));
      a = (1 - 2 * b(first + 2 * k)) * (amp - a);
    }
    return a;
  };
  static const double norm[4] = {std::sqrt(2.0), std::sqrt(10.0), std::sqrt(42.0), std::sqrt(170.0)};
  return CDouble(axis(0), axis(1)) / norm[mod];
}

}  // namespace mtr
