#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

/* verilator builds this file as c++ */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_BYTES 1024

static unsigned char message[MAX_BYTES];
static unsigned message_len;

void crc_ref_clear(void) { message_len = 0; }

/* bytes of a word in little-endian order, bits 7:0 first */
void crc_ref_push(uint64_t word) {
  if (message_len + 8 > MAX_BYTES) {
    fprintf(stderr, "FAIL crc_dpi: message longer than %d bytes\n", MAX_BYTES);
    exit(1);
  }
  for (int i = 0; i < 8; i++) {
    message[message_len++] = (unsigned char)(word >> (8 * i));
  }
}

uint32_t crc_ref_value(void) {
  return (uint32_t)crc32(0L, message, message_len);
}

#ifdef __cplusplus
}
#endif
