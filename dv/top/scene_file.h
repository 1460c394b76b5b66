#ifndef EGB_SCENE_FILE_H
#define EGB_SCENE_FILE_H

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "video_source.h"

namespace egb {

// frames written by the scene scripts: "EGBS", width, height, frames, then
// per frame the luma plane and the interleaved chroma plane, 16-bit little
// endian
inline bool load_scene(const std::string& path, std::vector<VideoFrame>& frames,
                       std::string& message) {
  FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) {
    message = "cannot open scene " + path;
    return false;
  }
  char magic[4];
  uint32_t header[3];
  bool ok = std::fread(magic, 1, 4, file) == 4 &&
            std::fread(header, 4, 3, file) == 3 &&
            std::memcmp(magic, "EGBS", 4) == 0;
  if (ok) {
    for (uint32_t index = 0; index < header[2] && ok; index++) {
      VideoFrame frame;
      frame.width = header[0];
      frame.height = header[1];
      size_t count = static_cast<size_t>(frame.width) * frame.height;
      frame.luma.resize(count);
      frame.chroma.resize(count);
      ok = std::fread(frame.luma.data(), 2, count, file) == count &&
           std::fread(frame.chroma.data(), 2, count, file) == count;
      frames.push_back(std::move(frame));
    }
  }
  std::fclose(file);
  if (!ok || frames.empty()) message = "bad scene file " + path;
  return ok && !frames.empty();
}

// a frame of another size, tiled from the scene frame
inline VideoFrame fit_frame(const VideoFrame& source, uint32_t width,
                            uint32_t height) {
  VideoFrame frame;
  frame.width = width;
  frame.height = height;
  frame.luma.resize(static_cast<size_t>(width) * height);
  frame.chroma.resize(static_cast<size_t>(width) * height);
  for (uint32_t y = 0; y < height; y++) {
    for (uint32_t x = 0; x < width; x++) {
      // keep the cb/cr phase of x when tiling
      uint32_t source_x = x % source.width;
      uint32_t source_y = y % source.height;
      size_t from = static_cast<size_t>(source_y) * source.width + source_x;
      size_t to = static_cast<size_t>(y) * width + x;
      frame.luma[to] = source.luma[from];
      frame.chroma[to] = source.chroma[from];
    }
  }
  return frame;
}

}  // namespace egb

#endif
