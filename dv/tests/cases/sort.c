/* Quick sort and insertion sort */

#include <stdint.h>

#include "grt_cases.h"

#define COUNT 200
#define SHORT_COUNT 64

/* Position-weighted sums of the sorted arrays, from grt_expected.py */
#define EXPECTED_QUICK 0x000035a908bde84cULL
#define EXPECTED_INSERTION 0x0000053d3082f79fULL

static uint32_t quick[COUNT];
static uint32_t insertion[SHORT_COUNT];

static void quick_sort(uint32_t *data, int low, int high)
{
  while (low < high) {
    uint32_t pivot = data[(low + high) / 2];
    int left = low;
    int right = high;

    /* Partition around the middle value */
    while (left <= right) {
      while (data[left] < pivot)
        left++;
      while (data[right] > pivot)
        right--;
      if (left <= right) {
        uint32_t value = data[left];
        data[left] = data[right];
        data[right] = value;
        left++;
        right--;
      }
    }

    /* Recurse into the smaller part and loop on the larger one */
    if (right - low < high - left) {
      quick_sort(data, low, right);
      low = left;
    } else {
      quick_sort(data, left, high);
      high = right;
    }
  }
}

static void insertion_sort(uint32_t *data, int count)
{
  for (int index = 1; index < count; index++) {
    uint32_t value = data[index];
    int position = index;
    while (position > 0 && data[position - 1] > value) {
      data[position] = data[position - 1];
      position--;
    }
    data[position] = value;
  }
}

static uint64_t weighted_sum(const uint32_t *data, int count)
{
  uint64_t sum = 0;
  for (int index = 0; index < count; index++)
    sum += (uint64_t)(index + 1) * data[index];
  return sum;
}

int main(void)
{
  uint64_t state = 0x9e3779b97f4a7c15ULL;
  uint64_t plain_sum = 0;

  /* Fill both arrays from one stream */
  for (int index = 0; index < COUNT; index++) {
    quick[index] = (uint32_t)grt_random(&state);
    plain_sum += quick[index];
    if (index < SHORT_COUNT)
      insertion[index] = quick[index];
  }

  quick_sort(quick, 0, COUNT - 1);
  insertion_sort(insertion, SHORT_COUNT);

  /* Check order, contents and the reference sums */
  for (int index = 1; index < COUNT; index++)
    if (quick[index - 1] > quick[index])
      return 1;
  for (int index = 1; index < SHORT_COUNT; index++)
    if (insertion[index - 1] > insertion[index])
      return 2;
  if (weighted_sum(quick, COUNT) != EXPECTED_QUICK)
    return 3;
  if (weighted_sum(insertion, SHORT_COUNT) != EXPECTED_INSERTION)
    return 4;
  uint64_t sorted_sum = 0;
  for (int index = 0; index < COUNT; index++)
    sorted_sum += quick[index];
  if (sorted_sum != plain_sum)
    return 5;
  return 0;
}
