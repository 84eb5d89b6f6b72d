// Receiver resets seen by the reset probes
#pragma once

#include <cstring>
#include <map>
#include <string>

namespace resets {

// Domains of tb_reset_probe.sv
constexpr int DomainBlock = 0;
constexpr int DomainCore = 1;

// Last level and falling edges of one reset
struct Net {
  int level = -1;
  int falls = 0;
};

// Resets by name, "rx<r> block" or "rx<r> core"
inline std::map<std::string, Net>& nets() {
  static std::map<std::string, Net> all;
  return all;
}

inline std::string name(const char* scope, int domain) {
  const char* at = std::strstr(scope, "g_rx[");
  const std::string rx = at == nullptr ? "rx?" : "rx" + std::string(1, at[5]);
  return rx + (domain == DomainBlock ? " block" : " core");
}

}  // namespace resets

// Called by the probes on every change
extern "C" void mgo_reset_change(const char* scope, int domain, int level) {
  resets::Net& net = resets::nets()[resets::name(scope, domain)];
  if (net.level == 1 && level == 0) ++net.falls;
  net.level = level;
}
