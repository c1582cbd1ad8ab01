#include <stdint.h>
#include <time.h>

#ifdef __cplusplus
extern "C" {
#endif

unsigned int ftb_crc32(const unsigned char *data, int len);
long long ftb_wall_ns(void);
long long ftb_cpu_ns(void);

#ifdef __cplusplus
}
#endif

/* CRC-32 OF IEEE 802.3, REFLECTED */
static uint32_t crc_table[256];
static int crc_ready;

static void crc_init(void) {
  uint32_t i, k, c;
  for (i = 0; i < 256; i++) {
    c = i;
    for (k = 0; k < 8; k++) c = (c & 1u) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
    crc_table[i] = c;
  }
  crc_ready = 1;
}

unsigned int ftb_crc32(const unsigned char *data, int len) {
  uint32_t c = 0xFFFFFFFFu;
  int i;
  if (!crc_ready) crc_init();
  for (i = 0; i < len; i++) c = crc_table[(c ^ data[i]) & 0xFFu] ^ (c >> 8);
  return c ^ 0xFFFFFFFFu;
}

long long ftb_wall_ns(void) {
  struct timespec ts;
  clock_gettime(CLOCK_MONOTONIC, &ts);
  return (long long)ts.tv_sec * 1000000000LL + ts.tv_nsec;
}

long long ftb_cpu_ns(void) {
  struct timespec ts;
  clock_gettime(CLOCK_PROCESS_CPUTIME_ID, &ts);
  return (long long)ts.tv_sec * 1000000000LL + ts.tv_nsec;
}
