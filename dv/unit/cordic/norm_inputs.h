#ifndef NORM_INPUTS_H
#define NORM_INPUTS_H

#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

struct Sample {
  int i;
  int q;
};

// every pair up to 64 per rail, the edges of the range, full-scale circles and random magnitudes
inline std::vector<Sample> norm_inputs(std::mt19937_64& rng, int random_count) {
  std::vector<Sample> samples;
  for (int i = -64; i <= 64; ++i) {
    for (int q = -64; q <= 64; ++q) samples.push_back({i, q});
  }
  const int kEdges[] = {-32768, -32767, -32766, -16384, -2049, -2048, -2047, -1, 0, 1, 2047, 2048, 2049, 16384, 32766, 32767};
  for (int i : kEdges) {
    for (int q : kEdges) samples.push_back({i, q});
  }
  for (int step = 0; step < 4096; ++step) {
    double phase = 2.0 * M_PI * step / 4096.0;
    for (double radius : {32767.0, 46340.0, 8192.0, 2048.0}) {
      long i = lround(radius * cos(phase));
      long q = lround(radius * sin(phase));
      i = i > 32767 ? 32767 : (i < -32768 ? -32768 : i);
      q = q > 32767 ? 32767 : (q < -32768 ? -32768 : q);
      samples.push_back({(int)i, (int)q});
    }
  }
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int count = 0; count < random_count; ++count) {
    if (count % 2) {
      samples.push_back({(int)(int16_t)rng(), (int)(int16_t)rng()});
    } else {
      double radius = exp(unit(rng) * log(46341.0));
      double phase = 2.0 * M_PI * unit(rng);
      long i = lround(radius * cos(phase));
      long q = lround(radius * sin(phase));
      i = i > 32767 ? 32767 : (i < -32768 ? -32768 : i);
      q = q > 32767 ? 32767 : (q < -32768 ? -32768 : q);
      samples.push_back({(int)i, (int)q});
    }
  }
  return samples;
}

#endif
