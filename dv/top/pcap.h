#pragma once

#include <cstdint>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

struct PcapFrame {
  uint64_t time_ns;
  std::vector<uint8_t> bytes;
};

inline std::vector<PcapFrame> read_pcap(const std::string& path) {
  FILE* file = fopen(path.c_str(), "rb");
  if (!file) throw std::runtime_error("cannot open " + path);
  uint32_t header[6];
  if (fread(header, 4, 6, file) != 6) {
    fclose(file);
    throw std::runtime_error("short pcap header in " + path);
  }
  bool nano;
  if (header[0] == 0xA1B23C4D)
    nano = true;
  else if (header[0] == 0xA1B2C3D4)
    nano = false;
  else {
    fclose(file);
    throw std::runtime_error("unsupported pcap byte order in " + path);
  }
  std::vector<PcapFrame> frames;
  uint32_t record[4];
  while (fread(record, 4, 4, file) == 4) {
    PcapFrame frame;
    frame.time_ns = uint64_t(record[0]) * 1000000000ull + uint64_t(record[1]) * (nano ? 1 : 1000);
    frame.bytes.resize(record[2]);
    if (fread(frame.bytes.data(), 1, record[2], file) != record[2]) {
      fclose(file);
      throw std::runtime_error("truncated pcap record in " + path);
    }
    frames.push_back(std::move(frame));
  }
  fclose(file);
  return frames;
}
