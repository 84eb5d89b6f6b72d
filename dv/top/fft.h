// Double-precision FFT
#pragma once

#include <cmath>
#include <complex>
#include <vector>

using cplx = std::complex<double>;

// Transform in place, negative exponent unless inverse (no 1/N scaling)
inline void fft_in_place(std::vector<cplx>& data, bool inverse = false) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const double angle = (inverse ? 2.0 : -2.0) * M_PI / double(len);
    const cplx step(std::cos(angle), std::sin(angle));
    for (size_t start = 0; start < n; start += len) {
      cplx w(1.0, 0.0);
      for (size_t k = 0; k < len / 2; ++k) {
        const cplx a = data[start + k];
        const cplx b = data[start + k + len / 2] * w;
        data[start + k] = a + b;
        data[start + k + len / 2] = a - b;
        w *= step;
      }
    }
  }
}

inline std::vector<cplx> fft(std::vector<cplx> data) {
  fft_in_place(data, false);
  return data;
}

inline std::vector<cplx> ifft(std::vector<cplx> data) {
  fft_in_place(data, true);
  return data;
}
