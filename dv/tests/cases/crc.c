/* CRC-32, FNV-1a and a hash table */

#include <stdint.h>

#include "grt_cases.h"

#define LENGTH 512
#define BITWISE_LENGTH 96
#define SLOTS 256
#define KEYS 150

/* Check values, from grt_expected.py */
#define EXPECTED_CHECK 0xcbf43926u
#define EXPECTED_CRC 0x01eb6940u
#define EXPECTED_FNV 0x26f92a63a45f3145ULL

static uint8_t buffer[LENGTH];
static uint32_t crc_table[256];
static uint64_t slots[SLOTS];
static uint64_t inserted[KEYS];

static uint32_t crc_bitwise(const uint8_t *data, int length)
{
  uint32_t crc = 0xffffffffu;
  for (int index = 0; index < length; index++) {
    crc ^= data[index];
    for (int bit = 0; bit < 8; bit++)
      crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1));
  }
  return ~crc;
}

static void crc_make_table(void)
{
  for (uint32_t byte = 0; byte < 256; byte++) {
    uint32_t crc = byte;
    for (int bit = 0; bit < 8; bit++)
      crc = (crc & 1) ? (crc >> 1) ^ 0xedb88320u : crc >> 1;
    crc_table[byte] = crc;
  }
}

static uint32_t crc_lookup(const uint8_t *data, int length)
{
  uint32_t crc = 0xffffffffu;
  for (int index = 0; index < length; index++)
    crc = crc_table[(crc ^ data[index]) & 0xff] ^ (crc >> 8);
  return ~crc;
}

static uint64_t fnv1a(const uint8_t *data, int length)
{
  uint64_t hash = 0xcbf29ce484222325ULL;
  for (int index = 0; index < length; index++) {
    hash ^= data[index];
    hash *= 0x100000001b3ULL;
  }
  return hash;
}

/* Insert or find a nonzero key with linear probing, returning its slot */
static int hash_probe(uint64_t key, int insert)
{
  unsigned slot = (unsigned)((key * 0x9e3779b97f4a7c15ULL) >> 56);
  while (slots[slot] != 0) {
    if (slots[slot] == key)
      return (int)slot;
    slot = (slot + 1) % SLOTS;
  }
  if (!insert)
    return -1;
  slots[slot] = key;
  return (int)slot;
}

int main(void)
{
  static const uint8_t check[] = "123456789";
  uint64_t state = 0x853c49e6748fea9bULL;

  for (int index = 0; index < LENGTH; index++)
    buffer[index] = (uint8_t)grt_random(&state);

  /* Both CRC forms against the standard check value and each other */
  crc_make_table();
  if (crc_bitwise(check, 9) != EXPECTED_CHECK || crc_lookup(check, 9) != EXPECTED_CHECK)
    return 1;
  if (crc_bitwise(buffer, BITWISE_LENGTH) != crc_lookup(buffer, BITWISE_LENGTH))
    return 2;
  if (crc_lookup(buffer, LENGTH) != EXPECTED_CRC)
    return 3;
  if (fnv1a(buffer, LENGTH) != EXPECTED_FNV)
    return 4;

  /* Fill the hash table and look up every key and its neighbour */
  for (int index = 0; index < KEYS; index++) {
    inserted[index] = grt_random(&state) | 1;
    hash_probe(inserted[index], 1);
  }
  for (int index = 0; index < KEYS; index++) {
    int slot = hash_probe(inserted[index], 0);
    if (slot < 0 || slots[slot] != inserted[index])
      return 5;
    if (hash_probe(inserted[index] + 1, 0) >= 0)
      return 6;
  }
  return 0;
}
