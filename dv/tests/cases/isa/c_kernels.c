// Compiled code: CRC-32, sorting, fixed-point arithmetic and struct copies
#include <stddef.h>
#include <stdint.h>

#include "ams_test.h"

// The compiler may call these for struct copies and array clears
void *memcpy(void *dest, const void *src, size_t count) {
  uint8_t *d = dest;
  const uint8_t *s = src;
  while (count--) *d++ = *s++;
  return dest;
}

void *memset(void *dest, int value, size_t count) {
  uint8_t *d = dest;
  while (count--) *d++ = (uint8_t)value;
  return dest;
}

static uint32_t crc32(const uint8_t *data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & -(crc & 1u));
  }
  return ~crc;
}

static void insertion_sort(int32_t *values, int count) {
  for (int i = 1; i < count; i++) {
    int32_t key = values[i];
    int j = i - 1;
    while (j >= 0 && values[j] > key) {
      values[j + 1] = values[j];
      j--;
    }
    values[j + 1] = key;
  }
}

typedef struct {
  int32_t id;
  int16_t gain_q15;
  uint8_t flags[10];
} channel_t;

static channel_t channels[4];
static int32_t samples[32];
static const uint8_t check_string[] = "123456789";

int main(void) {
  // the CRC-32 check value of "123456789"
  if (crc32(check_string, 9) != 0xCBF43926u) return 2;

  // pseudo-random values, sorted, then checked for order and sum
  uint32_t state = 12345;
  int64_t sum = 0;
  for (int i = 0; i < 32; i++) {
    state = state * 1103515245u + 12345u;
    samples[i] = (int32_t)(state >> 8) - (1 << 23);
    sum += samples[i];
  }
  insertion_sort(samples, 32);
  int64_t sorted_sum = 0;
  for (int i = 0; i < 32; i++) {
    if (i && samples[i - 1] > samples[i]) return 3;
    sorted_sum += samples[i];
  }
  if (sum != sorted_sum) return 4;

  // Q15 products and a 64-bit divide done in software
  int32_t a = -23170, b = 23170;
  int32_t product = (a * b) >> 15;
  if (product != -16384) return 5;
  volatile int64_t big = 0x123456789ABLL;
  if (big / 1000 != 1250999896LL) return 6;
  volatile uint32_t numerator = 1000000007u, denominator = 97u;
  if (numerator / denominator * denominator + numerator % denominator != 1000000007u) return 7;

  // struct copies through memcpy and memset
  channel_t local = {7, -1234, {1, 2, 3, 4, 5, 6, 7, 8, 9, 10}};
  for (int i = 0; i < 4; i++) {
    channels[i] = local;
    channels[i].id += i;
  }
  if (channels[3].id != 10 || channels[2].gain_q15 != -1234 || channels[1].flags[9] != 10) return 8;
  memset(channels, 0, sizeof(channels));
  if (channels[3].flags[0] != 0) return 9;
  return AMS_PASS;
}
