#include <cstdlib>

#include "mtr_model.h"

namespace mtr {

static int bitlen(uint64_t x) {
  int n = 0;
  while (x) {
    ++n;
    x >>= 1;
  }
  return n;
}

// round(2^(16 + mod) / sqrt(norm))
static const int64_t kScale[4] = {46341, 41449, 40450, 40211};

// floor(value / 2^shift) for shift >= 0
static int64_t floor_shift(int64_t value, int shift) {
  if (shift >= 63) return value < 0 ? -1 : 0;
  return value >> shift;
}

// PER-LAYER PARAMETERS

std::vector<DemapLayer> demap_params(const Sizes& sz, const Header& h, uint16_t llr_scale) {
  std::vector<DemapLayer> p(sz.lay);
  for (int k = 0; k < sz.lay; ++k) {
    const int64_t m = h.mu[k];
    int64_t v = h.v[k];
    int e = h.vexp;

    // VARIANCE FLOOR
    const int lead = bitlen(static_cast<uint64_t>(v)) - 1;
    if (v == 0 || lead + e < -4) {
      v = 1;
      e = -4;
    }

    // GAIN
    const MantExp r = recip(static_cast<uint64_t>(v));
    const uint64_t q = static_cast<uint64_t>(m) * llr_scale * static_cast<uint64_t>(r.mant);
    p[k].mu = m;
    if (q == 0) {
      p[k].mg = 0;
      p[k].ge = 0;
      continue;
    }
    const int n = bitlen(q);
    p[k].mg = static_cast<int64_t>(q >> (n - 16));
    p[k].ge = n - 45 - r.exp - e;
  }
  return p;
}

// PER-OP LLRS

std::vector<int> demap_op(const std::vector<DemapLayer>& params, const CVec& x, int mod, int layers) {
  const int q = mod_bits(mod);
  const int64_t c = kScale[mod];
  std::vector<int> llr;
  llr.reserve(static_cast<size_t>(layers) * q);

  for (int k = 0; k < layers; ++k) {
    const DemapLayer& p = params[k];

    // GAIN
    int64_t km = 0;
    int ek = -3;
    if (p.mg != 0) {
      const int64_t prod = p.mg * c;
      if ((prod >> 31) & 1) {
        km = prod >> 16;
        ek = p.ge - mod;
      } else {
        km = prod >> 15;
        ek = p.ge - mod - 1;
      }
      if (ek > -3) {
        km = 65535;
        ek = -3;
      }
    }

    // THRESHOLD
    const int64_t t = mod >= 1 ? floor_shift(p.mu * c, 17) : 0;
    const int64_t big_t = floor_shift(t * km, 10 - ek);

    // PIECEWISE VALUES PER DIMENSION
    int64_t values[2][4];
    const int64_t parts[2] = {x[k].re, x[k].im};
    for (int d = 0; d < 2; ++d) {
      const int64_t l0 = floor_shift(parts[d] * km, 8 - ek);
      const int64_t l2 = big_t - std::llabs(l0);
      const int64_t l4 = floor_shift(big_t, 1) - std::llabs(l2);
      const int64_t l6 = floor_shift(big_t, 2) - std::llabs(l4);
      values[d][0] = l0;
      values[d][1] = l2;
      values[d][2] = l4;
      values[d][3] = l6;
    }

    // b(2i) from I, b(2i+1) from Q
    for (int b = 0; b < q; ++b) {
      const int64_t l = values[b & 1][b >> 1];
      llr.push_back(static_cast<int>(saturate(floor_shift(l + 8, 4), 6)));
    }
  }
  return llr;
}

// SCALE OF A JOB

DemapScale::DemapScale(const Sizes& sz) : fresh_(sz.ten, true), scale_(sz.ten, 0x0100) {}

uint16_t DemapScale::batch(int tenant, bool job_start, uint16_t committed) {
  if (job_start || fresh_[tenant]) scale_[tenant] = committed;
  fresh_[tenant] = false;
  return scale_[tenant];
}

void DemapScale::soft_reset(int tenant) { fresh_[tenant] = true; }

std::vector<int> demap(const Sizes& sz, const Header& h, const CVec& x, int mod, uint16_t llr_scale,
                       int layers) {
  if (layers < 0) layers = h.layers;
  return demap_op(demap_params(sz, h, llr_scale), x, mod, layers);
}

Bits llr_vector_bits(const Sizes& sz, const std::vector<int>& llrs) {
  Bits b(sz.llr_vec_w());
  for (size_t j = 0; j < llrs.size(); ++j) b.set(6 * static_cast<int>(j), 6, static_cast<uint64_t>(llrs[j]) & 0x3Fu);
  return b;
}

}  // namespace mtr
