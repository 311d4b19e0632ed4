#include <algorithm>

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

ResetOutcome ul_soft_reset(const Sizes& sz, int tenant, const std::vector<ResetPacket>& packets) {
  ResetOutcome r;
  for (const ResetPacket& p : packets) {
    std::vector<Beat> out;
    if (p.complete) {
      out = p.beats;
      r.status.push_back(p.beats.empty() ? ST_OK : p.beats.back().user);
    } else {
      const size_t kept = std::min(p.presented, p.beats.size());
      out.assign(p.beats.begin(), p.beats.begin() + static_cast<long>(kept));
      for (Beat& b : out) {
        b.last = false;
        b.user = 0;
      }

      // Cut after the presented beats
      if (!out.empty()) {
        Beat cut;
        cut.data = Bits(sz.llr_beat_w());
        cut.last = true;
        cut.user = ST_RESET;
        cut.dest = tenant;
        out.push_back(cut);
      }
      r.status.push_back(ST_RESET);
    }
    r.packets.push_back(out);
  }
  return r;
}

}  // namespace mtr
