#include "mtr_model.h"

namespace mtr {

std::vector<Beat> pack_llrs(const Sizes& sz, int tenant, const std::vector<std::vector<int>>& llrs,
                            int status) {
  const int w = sz.llr_beat_w();
  std::vector<int> stream;
  for (const auto& v : llrs) stream.insert(stream.end(), v.begin(), v.end());
  const long bits = 6L * static_cast<long>(stream.size());

  // An OK packet ends with its last LLR; a closed one always adds a terminating beat.
  long beats = status == ST_OK ? (bits + w - 1) / w : bits / w + 1;
  if (beats == 0) beats = 1;

  std::vector<Beat> out(beats);
  for (auto& b : out) {
    b.data = Bits(w);
    b.dest = tenant;
  }
  // An LLR can straddle two beats, so place it bit by bit.
  for (size_t i = 0; i < stream.size(); ++i)
    for (int k = 0; k < 6; ++k) {
      const long pos = 6L * static_cast<long>(i) + k;
      out[pos / w].data.set(static_cast<int>(pos % w), 1, (static_cast<uint64_t>(stream[i]) >> k) & 1u);
    }
  out.back().last = true;
  out.back().user = status;
  return out;
}

}  // namespace mtr
