#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "port_frame_check.h"
#include "video_check.h"

// the stream checkers on made-up frames: every stream a correct block can send
// must pass both, and each planted fault must fail the model comparison, and
// the port check where it breaks the frame structure
namespace {

using egb::StreamBeat;

constexpr uint32_t kWidth = 6;
constexpr uint32_t kHeight = 3;

struct Frame {
  uint64_t number = 0;
  bool cut = false;
  uint64_t most = 0;  // pixels of the longest prefix of a cut frame
  std::vector<uint32_t> data;
};

Frame make_frame(uint64_t number, bool cut, uint64_t most, uint32_t seed) {
  Frame frame;
  frame.number = number;
  frame.cut = cut;
  frame.most = cut ? most : kWidth * kHeight;
  for (uint32_t n = 0; n < kWidth * kHeight; n++) frame.data.push_back(0x100000 + seed * 64 + n);
  return frame;
}

// the model's beats: a cut frame's longest prefix and the padding to its line end
void expect(const Frame& frame, std::deque<egb::OutBeat>& out) {
  uint64_t end = frame.cut ? (frame.most + kWidth - 1) / kWidth * kWidth : frame.most;
  for (uint64_t n = 0; n < end; n++) {
    egb::OutBeat beat;
    beat.frame = frame.number;
    beat.x = n % kWidth;
    beat.y = static_cast<uint32_t>(n / kWidth);
    beat.width = kWidth;
    beat.user = n == 0;
    beat.last = beat.x == kWidth - 1;
    beat.cut = frame.cut;
    beat.fill = n >= frame.most;
    beat.data = beat.fill ? egb::VideoCheck::kPaddingData : frame.data[n];
    out.push_back(beat);
  }
}

// what the block sends of a frame of which `sent` pixels go out
void send(const Frame& frame, uint64_t sent, std::deque<StreamBeat>& seen) {
  uint64_t end = (sent + kWidth - 1) / kWidth * kWidth;
  for (uint64_t n = 0; n < end; n++) {
    StreamBeat beat;
    beat.user = n == 0;
    beat.last = n % kWidth == kWidth - 1;
    beat.data = n < sent ? frame.data[n] : egb::VideoCheck::kPaddingData;
    seen.push_back(beat);
  }
}

using Edit = void (*)(std::deque<StreamBeat>&);

uint64_t port_failures = 0;

// frame 0 complete, frame 1 cut with at most `most` pixels, frame 2 complete;
// the block sends `sent` pixels of frame 1
uint64_t run(uint64_t most, uint64_t sent, bool same_start, Edit edit) {
  Frame first = make_frame(0, false, 0, 1);
  Frame cut = make_frame(1, true, most, 2);
  Frame last = make_frame(2, false, 0, 3);
  if (same_start) last.data[0] = cut.data[0];
  std::deque<egb::OutBeat> out;
  expect(first, out);
  expect(cut, out);
  expect(last, out);
  std::deque<StreamBeat> seen;
  send(first, kWidth * kHeight, seen);
  send(cut, sent, seen);
  send(last, kWidth * kHeight, seen);
  if (edit) edit(seen);

  egb::PortFrameCheck port;
  port_failures = 0;
  port.fail = [](const std::string&) { port_failures++; };
  for (int frame = 0; frame < 3; frame++) port.frame_started(kWidth, kHeight);
  for (const StreamBeat& beat : seen) port.beat(beat);
  port.finish();

  egb::VideoCheck check;
  uint64_t failures = 0;
  check.fail = [&failures](const std::string&) { failures++; };
  bool more = true;
  check.more_output = [&more] { return more; };
  // the stream arrives beat by beat
  std::deque<StreamBeat> arrived;
  for (const StreamBeat& beat : seen) {
    arrived.push_back(beat);
    check.compare(arrived, out);
  }
  more = false;
  check.compare(arrived, out);
  check.finish(arrived, out);
  if (!arrived.empty() || !out.empty()) failures++;
  return failures;
}

}  // namespace

int main() {
  uint64_t wrong = 0;
  uint64_t runs = 0;
  // every even prefix up to the longest, with and without the next frame
  // starting like the cut one
  for (uint64_t most : {0u, 2u, 6u, 10u, 12u}) {
    for (uint64_t sent = 0; sent <= most; sent += 2) {
      for (bool same : {false, true}) {
        runs++;
        if (run(most, sent, same, nullptr) || port_failures) {
          std::printf("prefix %llu of %llu%s: failed, must pass\n",
                      static_cast<unsigned long long>(sent),
                      static_cast<unsigned long long>(most), same ? ", same first beat" : "");
          wrong++;
        }
      }
    }
  }

  struct Fault {
    const char* name;
    uint64_t most;
    uint64_t sent;
    Edit edit;
    bool port = false;
  };
  const Fault faults[] = {
      {"more pixels than the chain can pass", 8, 10, nullptr},
      {"a whole line more than the chain can pass", 6, 12, nullptr},
      {"a wrong pixel value", 10, 8,
       [](std::deque<StreamBeat>& seen) { seen[kWidth * kHeight + 3].data ^= 1; }},
      {"an odd prefix", 10, 8,
       [](std::deque<StreamBeat>& seen) {
         seen[kWidth * kHeight + 7].data = egb::VideoCheck::kPaddingData;
       }},
      {"a pixel after the padding", 10, 8,
       [](std::deque<StreamBeat>& seen) { seen[kWidth * kHeight + 10].data = 0x123; }},
      {"tlast missing on the completion", 10, 8,
       [](std::deque<StreamBeat>& seen) { seen[kWidth * kHeight + 11].last = false; }, true},
      {"tuser on a line of the cut frame", 12, 12,
       [](std::deque<StreamBeat>& seen) { seen[kWidth * kHeight + kWidth].user = true; }, true},
      {"tuser inside a line", 12, 12,
       [](std::deque<StreamBeat>& seen) { seen[kWidth * kHeight + 2].user = true; }, true},
      {"tlast one beat early", 10, 8,
       [](std::deque<StreamBeat>& seen) { seen[kWidth - 2].last = true; }, true},
      {"a line one beat short", 10, 8,
       [](std::deque<StreamBeat>& seen) { seen.erase(seen.begin() + kWidth + 2); }, true},
      {"a frame without tuser", 10, 8,
       [](std::deque<StreamBeat>& seen) { seen[0].user = false; }, true},
      {"a line after the completion", 10, 8,
       [](std::deque<StreamBeat>& seen) {
         std::deque<StreamBeat> line;
         for (uint32_t x = 0; x < kWidth; x++) {
           StreamBeat beat;
           beat.data = egb::VideoCheck::kPaddingData;
           beat.last = x == kWidth - 1;
           line.push_back(beat);
         }
         seen.insert(seen.begin() + kWidth * kHeight + 2 * kWidth, line.begin(), line.end());
       }},
      {"the complete frame cut short", 10, 8,
       [](std::deque<StreamBeat>& seen) { seen.pop_back(); }, true},
      {"a line more in a complete frame", 10, 8,
       [](std::deque<StreamBeat>& seen) {
         std::deque<StreamBeat> line(seen.begin(), seen.begin() + kWidth);
         line.front().user = false;
         seen.insert(seen.begin() + kWidth, line.begin(), line.end());
       }, true},
  };
  for (const Fault& fault : faults) {
    runs++;
    if (run(fault.most, fault.sent, false, fault.edit) == 0) {
      std::printf("%s: passed, must fail\n", fault.name);
      wrong++;
    }
    if (fault.port && port_failures == 0) {
      std::printf("%s: passed the port check, must fail it\n", fault.name);
      wrong++;
    }
  }
  std::printf("video check: %llu of %llu runs wrong\n", static_cast<unsigned long long>(wrong),
              static_cast<unsigned long long>(runs));
  return wrong ? 1 : 0;
}
