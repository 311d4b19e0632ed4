#include <algorithm>
#include <cmath>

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

CMat mask_h(const Sizes& sz, const CMat& h, unsigned mask, int layers) {
  CMat m(static_cast<size_t>(sz.ant) * sz.lay);
  for (int a = 0; a < sz.ant; ++a) {
    if (!((mask >> (a / sz.lane_ant())) & 1u)) continue;
    for (int l = 0; l < layers && l < sz.lay; ++l) m[a * sz.lay + l] = h[a * sz.lay + l];
  }
  return m;
}

int64_t normalize(int64_t value, int exp) {
  int s = exp - 22;
  if (s > 0) return (value + (int64_t(1) << (s - 1))) >> s;
  return value * (int64_t(1) << (-s));
}

GramOut gram(const Sizes& sz, const CMat& h, unsigned mask, int layers, uint32_t rho,
             uint32_t pivot_floor) {
  const int n = sz.lay;
  const CMat hm = mask_h(sz, h, mask, layers);
  GramOut out;
  out.graw.assign(static_cast<size_t>(n) * n, CInt{});
  out.g.assign(static_cast<size_t>(n) * n, CInt{});
  out.norm.assign(n, 0);

  // EXACT GRAM
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) {
      int64_t re = 0;
      int64_t im = 0;
      for (int a = 0; a < sz.ant; ++a) {
        const CInt& x = hm[a * n + i];
        const CInt& y = hm[a * n + j];
        re += x.re * y.re + x.im * y.im;
        im += x.re * y.im - x.im * y.re;
      }
      out.graw[i * n + j] = CInt{re, im};
    }

  // BLOCK EXPONENT
  int64_t gmax = 0;
  for (int i = 0; i < n; ++i) {
    gmax = std::max(gmax, out.graw[i * n + i].re);
    out.norm[i] = static_cast<uint64_t>(out.graw[i * n + i].re);
  }
  out.exp = bitlen(static_cast<uint64_t>(gmax) + rho);

  // NORMALIZATION
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) {
      out.g[i * n + j].re = normalize(out.graw[i * n + j].re, out.exp);
      out.g[i * n + j].im = normalize(out.graw[i * n + j].im, out.exp);
    }
  out.nrho = normalize(rho, out.exp);
  out.nfloor = std::min<int64_t>(normalize(pivot_floor, out.exp), (int64_t(1) << 23) - 1);
  return out;
}

std::vector<int> rank_users(const Sizes& sz, const std::vector<uint64_t>& norm) {
  std::vector<int> idx(sz.lay);
  for (int l = 0; l < sz.lay; ++l) idx[l] = l;
  std::stable_sort(idx.begin(), idx.end(), [&](int a, int b) { return norm[a] > norm[b]; });
  return idx;
}

std::array<uint32_t, 2> rank_registers(const std::vector<int>& rank) {
  std::array<uint32_t, 2> regs{};
  for (size_t r = 0; r < rank.size() && r < 16; ++r) regs[r / 8] |= (static_cast<uint32_t>(rank[r]) & 0xFu) << (4 * (r % 8));
  return regs;
}

}  // namespace mtr
