/* Binary and linear search in a sorted table */

#include <stdint.h>

#include "grt_cases.h"

#define COUNT 400
#define QUERIES 200
#define LINEAR_COUNT 64
#define LINEAR_QUERIES 40

/* Hits and index sums, from grt_expected.py */
#define EXPECTED_HITS 32
#define EXPECTED_INDEX_SUM 7470
#define EXPECTED_LINEAR_HITS 10

static uint32_t keys[COUNT];

static int binary_search(const uint32_t *table, int count, uint32_t key)
{
  int low = 0;
  int high = count - 1;
  while (low <= high) {
    int middle = (low + high) >> 1;
    if (table[middle] == key)
      return middle;
    if (table[middle] < key)
      low = middle + 1;
    else
      high = middle - 1;
  }
  return -1;
}

static int linear_search(const uint32_t *table, int count, uint32_t key)
{
  for (int index = 0; index < count; index++)
    if (table[index] == key)
      return index;
  return -1;
}

int main(void)
{
  uint64_t state = 0x2545f4914f6cdd1dULL;

  /* Build strictly increasing keys with gaps of 5 to 8 */
  uint32_t key = 0;
  for (int index = 0; index < COUNT; index++) {
    key += 5 + (uint32_t)(grt_random(&state) & 3);
    keys[index] = key;
  }

  /* Search the whole table */
  int hits = 0;
  int index_sum = 0;
  for (int query = 0; query < QUERIES; query++) {
    uint32_t wanted = (uint32_t)(grt_random(&state) % (key + 16));
    int found = binary_search(keys, COUNT, wanted);
    if (found >= 0) {
      if (keys[found] != wanted)
        return 1;
      hits++;
      index_sum += found;
    }
  }

  /* Compare both searches on the start of the table */
  int linear_hits = 0;
  for (int query = 0; query < LINEAR_QUERIES; query++) {
    uint32_t wanted = (uint32_t)(grt_random(&state) % (keys[LINEAR_COUNT - 1] + 4));
    int found = linear_search(keys, LINEAR_COUNT, wanted);
    if (found != binary_search(keys, LINEAR_COUNT, wanted))
      return 2;
    linear_hits += found >= 0;
  }

  if (hits != EXPECTED_HITS || index_sum != EXPECTED_INDEX_SUM)
    return 3;
  if (linear_hits != EXPECTED_LINEAR_HITS)
    return 4;
  return 0;
}
