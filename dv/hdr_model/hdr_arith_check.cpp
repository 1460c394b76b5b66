#include <cstdint>
#include <cstdio>

#include "egb_hdr_arith.h"

// the merge arithmetic against the reset table of the specification and
// against values worked out by hand from its rules
namespace {

int failures = 0;

void check(bool ok, const char* what, long long seen, long long expected) {
  if (ok) return;
  failures++;
  std::printf("FAIL %s: %lld, expected %lld\n", what, seen, expected);
}

void equal(const char* what, long long seen, long long expected) {
  check(seen == expected, what, seen, expected);
}

// Reset values of HDR_CURVE
const uint32_t kResetTable[65] = {
    0x0FFC00, 0x0E4BFF, 0x0D0D1B, 0x0C1543, 0x0B4D7B, 0x0A1C02, 0x093A84, 0x088B44, 0x07FE00,
    0x0725FF, 0x06868D, 0x060AA1, 0x05A6BE, 0x050E01, 0x049D42, 0x0445A2, 0x03FF00, 0x039300,
    0x034347, 0x030551, 0x02D35F, 0x028701, 0x024EA1, 0x0222D1, 0x01FF80, 0x01C980, 0x01A1A3,
    0x0182A8, 0x0169AF, 0x014380, 0x012751, 0x011169, 0x00FFC0, 0x00E4C0, 0x00D0D2, 0x00C154,
    0x00B4D8, 0x00A1C0, 0x0093A8, 0x0088B4, 0x007FE0, 0x007260, 0x006869, 0x0060AA, 0x005A6C,
    0x0050E0, 0x0049D4, 0x00445A, 0x003FF0, 0x003930, 0x003434, 0x003055, 0x002D36, 0x002870,
    0x0024EA, 0x00222D, 0x001FF8, 0x001C98, 0x001A1A, 0x00182B, 0x00169B, 0x001438, 0x001275,
    0x001117, 0x000FFC};

egb::HdrPixel pixel(uint32_t short_y, uint32_t short_c, uint32_t long_y, uint32_t long_c,
                    bool has_long) {
  egb::HdrPixel value;
  value.short_y = short_y;
  value.short_c = short_c;
  value.long_y = long_y;
  value.long_c = long_c;
  value.has_long = has_long;
  return value;
}

}  // namespace

int main() {
  // reset curve
  uint32_t curve[65];
  egb::hdr_reset_curve(curve);
  int knots_wrong = 0;
  for (int knot = 0; knot < egb::kHdrKnots; knot++) {
    if (curve[knot] != kResetTable[knot]) {
      knots_wrong++;
      std::printf("FAIL knot %d: 0x%06X, table 0x%06X\n", knot, curve[knot], kResetTable[knot]);
    }
  }
  failures += knots_wrong;
  std::printf("reset curve: %d of 65 knots differ from the table\n", knots_wrong);

  // round half to even
  const struct {
    long long value;
    int shift;
    long long expected;
  } rounding[] = {{3, 1, 2},   {1, 1, 0},   {5, 1, 2},   {-1, 1, 0},  {-3, 1, -2},
                  {-5, 1, -2}, {-7, 2, -2}, {-6, 2, -2}, {-2, 2, 0},  {-10, 2, -2},
                  {-9, 2, -2}, {7, 2, 2},   {6, 2, 2},   {10, 2, 2},  {11, 2, 3},
                  {0, 5, 0},   {-1, 5, 0},  {-16, 5, 0}, {-17, 5, -1}, {48, 5, 2}};
  for (const auto& item : rounding) {
    equal("round", egb::hdr_round_shift(item.value, item.shift), item.expected);
  }

  // tone curve of the reset settings
  egb::HdrSettings reset;
  equal("gain U=0", egb::hdr_gain(reset.curve, 0), 0x0FFC00);
  equal("gain U=15", egb::hdr_gain(reset.curve, 15), 0x0FFC00);
  equal("gain U=16", egb::hdr_gain(reset.curve, 16), 0x0FFC00);
  // U=17: e=4, f=32768, s=0, t=32768, 1047552 + round(-110593 / 4)
  equal("gain U=17", egb::hdr_gain(reset.curve, 17), 1019904);
  // U=21: e=4, f=163840, s=1, t=32768, 936959 + round(-81636 / 4)
  equal("gain U=21", egb::hdr_gain(reset.curve, 21), 916550);
  equal("gain U=1024", egb::hdr_gain(reset.curve, 1024), 0x01FF80);
  // U=6400: e=12, f=294912, s=34, t=32768, 53458 + round(-991.5)
  equal("gain U=6400", egb::hdr_gain(reset.curve, 6400), 52466);
  // U=1047552: e=19, f=523264, s=63, t=130048, 4375 + round(-280.79)
  equal("gain U=1047552", egb::hdr_gain(reset.curve, 1047552), 4094);

  // dark pair below the knee: w=0, U=6400, V=5632, Y=round(80.057), C=512+round(70.45)
  {
    egb::HdrPixel pair[2] = {pixel(6, 600, 100, 600, true), pixel(6, 600, 100, 600, true)};
    uint32_t out[2];
    egb::HdrTrace trace[2];
    egb::hdr_merge_pair(reset, pair, 2, out, trace);
    equal("dark w", trace[0].weight, 0);
    equal("dark U", trace[0].luma, 6400);
    equal("dark V", trace[0].chroma, 5632);
    equal("dark Y", out[0] & 0x3FF, 80);
    equal("dark C", out[0] >> 10, 582);
    equal("dark pixel 1", out[1], out[0]);
  }

  // lone short pixel without a long pixel: U=A/16=1024, V=B/16, G=K24
  {
    egb::HdrPixel lone = pixel(1, 520, 999, 3, false);
    uint32_t out = 0;
    egb::HdrTrace trace;
    egb::hdr_merge_pair(reset, &lone, 1, &out, &trace);
    equal("alone w", trace.weight, 4096);
    equal("alone U", trace.luma, 1024);
    equal("alone V", trace.chroma, 8192);
    equal("alone Y", out & 0x3FF, 32);
    equal("alone C", out >> 10, 768);
    lone.short_c = 600;
    egb::hdr_merge_pair(reset, &lone, 1, &out, &trace);
    equal("alone C clamp", out >> 10, 1023);
  }

  // dark short alone at R=0x123: A=873, U=round(218.25), e=7, f=368640, s=14,
  // t=106496, G=302402 + round(-22432 * 0.8125), Y=round(14.77), V=-873,
  // C=512+round(-59.15)
  {
    egb::HdrSettings fine = reset;
    fine.ratio = 0x123;
    egb::HdrPixel lone = pixel(3, 500, 0, 0, false);
    uint32_t out = 0;
    egb::HdrTrace trace;
    egb::hdr_merge_pair(fine, &lone, 1, &out, &trace);
    equal("fine U", trace.luma, 218);
    equal("fine V", trace.chroma, -873);
    equal("fine G", trace.gain, 284176);
    equal("fine Y", out & 0x3FF, 15);
    equal("fine C", out >> 10, 453);
  }

  // blend at R=16.5: w=2112, U=round(52600.5) to even, pair weight from the bright pixel
  {
    egb::HdrSettings blend = reset;
    blend.ratio = 0x1080;
    egb::HdrPixel pair[2] = {pixel(51, 700, 801, 650, true), pixel(60, 400, 900, 500, true)};
    uint32_t out[2];
    egb::HdrTrace trace[2];
    egb::hdr_merge_pair(blend, pair, 2, out, trace);
    equal("blend w0", trace[0].weight, 2112);
    equal("blend w1", trace[1].weight, 4096);
    equal("blend wp", trace[0].pair_weight, 4096);
    equal("blend U0", trace[0].luma, 52600);
    equal("blend V0", trace[0].chroma, 198528);
    // pixel 1: w=4096, U=60*4224/4=63360, V=(400-512)*4224/4=-118272
    equal("blend U1", trace[1].luma, 63360);
    equal("blend V1", trace[1].chroma, -118272);
    // G0: e=15, s=46, t=55168, 18900 + round(-590.10); G1: s=47, t=96256, 17498 + round(-829.84)
    equal("blend G0", trace[0].gain, 18310);
    equal("blend G1", trace[1].gain, 16668);
    // Y0=round(229.62), Y1=round(251.79), C0 clamps, C1=512+round(-493.16)
    equal("blend Y0", out[0] & 0x3FF, 230);
    equal("blend Y1", out[1] & 0x3FF, 252);
    equal("blend C0", out[0] >> 10, 1023);
    equal("blend C1", out[1] >> 10, 19);
  }

  // ghost: |256 * 801 - 30 * 4096| = 82176 > 65536 turns w=2112 into 4096
  {
    egb::HdrPixel ghost = pixel(30, 512, 801, 512, true);
    uint32_t out = 0;
    egb::HdrTrace trace;
    egb::hdr_merge_pair(reset, &ghost, 1, &out, &trace);
    equal("ghost w", trace.weight, 4096);
    equal("ghost U", trace.luma, 30720);
    ghost.short_y = 40;
    egb::hdr_merge_pair(reset, &ghost, 1, &out, &trace);
    equal("no ghost w", trace.weight, 2112);
  }

  std::printf("merge arithmetic checks: %s\n", failures ? "FAIL" : "pass");
  return failures ? 1 : 0;
}
