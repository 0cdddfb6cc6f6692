// =============================================================================
// nr_tb_dpi.cpp
// Simulator error count and pcap writer for the testbench
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <vector>

#include "svdpi.h"
#include "verilated.h"

extern "C" int nr_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

extern "C" void nr_tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

// -----------------------------------------------------------------------------
// Pcap files
// -----------------------------------------------------------------------------

static std::vector<FILE *> pcap_files;

static void put32(FILE *file, uint32_t value) {
  unsigned char bytes[4] = {static_cast<unsigned char>(value), static_cast<unsigned char>(value >> 8),
                            static_cast<unsigned char>(value >> 16),
                            static_cast<unsigned char>(value >> 24)};
  fwrite(bytes, 1, sizeof bytes, file);
}

// Classic pcap, Ethernet link type, microsecond time stamps
extern "C" int nr_tb_pcap_open(const char *path) {
  FILE *file = fopen(path, "wb");
  if (file == nullptr) return -1;
  put32(file, 0xa1b2c3d4u);
  put32(file, 0x00040002u);
  put32(file, 0);
  put32(file, 0);
  put32(file, 65535);
  put32(file, 1);
  pcap_files.push_back(file);
  return static_cast<int>(pcap_files.size() - 1);
}

static FILE *pcap_file(int handle) {
  if (handle < 0 || handle >= static_cast<int>(pcap_files.size())) return nullptr;
  return pcap_files[handle];
}

// The time stamp holds the clock cycle: one microsecond in a pcap viewer
// reads as one cycle.
extern "C" void nr_tb_pcap_record(int handle, long long cycle, int length) {
  FILE *file = pcap_file(handle);
  if (file == nullptr) return;
  put32(file, static_cast<uint32_t>(static_cast<unsigned long long>(cycle) / 1000000));
  put32(file, static_cast<uint32_t>(static_cast<unsigned long long>(cycle) % 1000000));
  put32(file, static_cast<uint32_t>(length));
  put32(file, static_cast<uint32_t>(length));
}

// Byte 0 of the beat is bits 7:0 of word 0
extern "C" void nr_tb_pcap_beat(int handle, const svBitVecVal *data, int bytes) {
  unsigned char line[64];
  FILE *file = pcap_file(handle);
  if (file == nullptr || bytes < 0) return;
  if (bytes > 64) bytes = 64;
  for (int i = 0; i < bytes; i++) line[i] = static_cast<unsigned char>(data[i / 4] >> (8 * (i % 4)));
  fwrite(line, 1, bytes, file);
}

extern "C" void nr_tb_pcap_close(int handle) {
  FILE *file = pcap_file(handle);
  if (file == nullptr) return;
  fclose(file);
  pcap_files[handle] = nullptr;
}
