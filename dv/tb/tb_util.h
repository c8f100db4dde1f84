// Packet helpers and an independent ESP implementation on libcrypto
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "al_model.h"

namespace tb {

using al::Bytes;

uint16_t checksum(const uint8_t* data, int length);
uint16_t get16(const Bytes& b, size_t at);
uint32_t get32(const Bytes& b, size_t at);
uint64_t get64(const Bytes& b, size_t at);
void put16(Bytes& b, size_t at, uint16_t v);
void put32(Bytes& b, size_t at, uint32_t v);
void put64(Bytes& b, size_t at, uint64_t v);
std::string hex(const Bytes& b, size_t from = 0, size_t count = 32);

// IPv4 header fields
struct Ipv4 {
  bool ok = false;  // long enough for the header that IHL announces
  int ihl = 0;
  int total = 0;
  uint16_t ident = 0;
  bool df = false;
  bool mf = false;
  int offset = 0;  // bytes
  int ttl = 0;
  int proto = 0;
  bool checksum_ok = false;
};
Ipv4 parse_ipv4(const Bytes& b);

// Rewrites the header checksum in place
void fix_checksum(Bytes& packet);

// Outer IPv4 plus ESP with GCM over the given encrypted-region plaintext.
// The region is inner packet, padding, pad length and next header.
Bytes esp_seal(const al::SaConfig& sa, const Bytes& region, uint64_t seq, uint16_t ident,
               uint8_t tos, bool df, uint8_t ttl);

// Encrypted-region plaintext that a correct peer builds for an inner packet
Bytes esp_region(const Bytes& inner, int pad_extra, uint8_t next_header);

// Checks the ICV of a whole outer ESP packet and returns the region plaintext.
// The high sequence word comes from the IV, which carries the whole number.
bool esp_open(const al::SaConfig& sa, const Bytes& outer, Bytes* region, std::string* why);

// Puts fragments of one outer packet back together (offset order not assumed)
bool reassemble(const std::vector<Bytes>& fragments, Bytes* whole, std::string* why);

}  // namespace tb
