#include <algorithm>

#include "udc_model_int.h"

namespace udc {

SliceContext::SliceContext(const Config& cfg, const Derived& drv, const SlicePlan& plan)
    : cfg_(cfg), drv_(drv), plan_(plan), fmt_(make_format(cfg)) {
  const int luma_len = kGroupPix * drv.G;
  const int chroma_len = cfg.chroma == kChroma444 ? luma_len : kGroupPix * drv.Gc;
  rec_.resize(cfg.slice_height);
  for (auto& line : rec_) {
    line[0].assign(luma_len, 0);
    line[1].assign(chroma_len, 0);
    line[2].assign(chroma_len, 0);
  }
}

void SliceContext::start_line() {
  ps_ = {0, 0, 0};
  last_bp_ = 0;
}

GroupTag SliceContext::make_tag(int col, int n) const {
  GroupTag tag;
  tag.col = col;
  tag.row = plan_.row;
  tag.n = n;
  tag.line = n / drv_.G;
  tag.group = n % drv_.G;
  tag.slice_first = n == 0;
  tag.slice_last = n == drv_.Ns - 1;
  tag.line_first = tag.group == 0;
  tag.line_last = tag.group == drv_.G - 1;
  tag.first_line = tag.line == 0;
  tag.chroma_lines = (plan_.carry[tag.line].cb ? 1 : 0) | (plan_.carry[tag.line].cr ? 2 : 0);
  tag.last_pix = plan_.layout[n].real_pix - 1;
  return tag;
}

// NEIGHBOURS OF ONE GROUP
GroupIn SliceContext::make_input(int n) const {
  GroupIn in;
  const int line = n / drv_.G;
  const GroupLayout& layout = plan_.layout[n];
  in.first_line = line == 0;
  in.ich_on = drv_.ich_on;
  in.history = n >= kHistoryLag ? &ring_[n % kHistoryLag] : nullptr;
  for (int c = 0; c < kNumComp; ++c) {
    const UnitPlace& place = layout.unit[c];
    UnitIn& unit = in.unit[c];
    unit.ps = ps_[c];
    if (!place.present) continue;
    unit.present = true;
    unit.ss = place.ss;
    unit.len_min = place.len_min;
    unit.pos = place.start;
    unit.real = place.real;
    const int above = plan_.above_line[line][c];
    unit.has_above = above >= 0;
    if (unit.has_above) {
      const std::vector<int>& up = rec_[above][c];
      for (int d = 0; d < kAboveWindow; ++d)
        unit.above[d] = up[std::clamp(place.start - kAboveOffset + d, 0, place.line_len - 1)];
    }
    if (place.start > 0)
      unit.left = rec_[line][c][place.start - 1];
    else
      unit.left = unit.has_above ? unit.above[kAboveOffset] : midpoint(fmt_, c);
  }
  if (drv_.bp_on) {
    const int start = layout.unit[0].start;
    for (int idx = 0; idx < kBpMaxVector; ++idx) {
      const int pos = start - kBpMaxVector + idx;
      if (pos < 0) continue;
      for (int c = 0; c < kNumComp; ++c) in.bp_left[idx][c] = rec_[line][c][pos];
    }
  }
  return in;
}

// STATE AFTER ONE GROUP
void SliceContext::finish_group(int n, const GroupOut& out) {
  const int line = n / drv_.G;
  const GroupLayout& layout = plan_.layout[n];
  for (int c = 0; c < kNumComp; ++c) {
    const UnitPlace& place = layout.unit[c];
    if (!place.present) continue;
    for (int j = 0; j < kGroupPix; ++j) rec_[line][c][place.start + j] = out.rec[c][j];
  }
  ps_ = out.ps;
  if (out.mode == Mode::Bp) last_bp_ = out.bp.vector;
  if (drv_.ich_on) {
    for (int j = 0; j < layout.real_pix; ++j) history_update(current_, {out.rec[0][j], out.rec[1][j], out.rec[2][j]});
    ring_[n % kHistoryLag] = current_;
  }
}

void store_slice_rec(const Config& cfg, const SlicePlan& plan, const SliceContext& ctx, int col,
                     CodedPicture& coded) {
  const int L = cfg.slice_width;
  const bool sub = cfg.chroma != kChroma444;
  const int chroma_len = sub ? L / 2 : L;
  for (int l = 0; l < cfg.slice_height; ++l) {
    const int y = plan.row * cfg.slice_height + l;
    for (int pos = 0; pos < L; ++pos) coded.at(col * L + pos, y, 0) = ctx.rec_line(l, 0)[pos];
    const bool carries[kNumComp] = {true, plan.carry[l].cb, plan.carry[l].cr};
    for (int c = 1; c < kNumComp; ++c) {
      if (!carries[c]) continue;
      for (int pos = 0; pos < chroma_len; ++pos) coded.at(col * chroma_len + pos, y, c) = ctx.rec_line(l, c)[pos];
    }
  }
}

}  // namespace udc
