/* String handling */

#include <stdint.h>
#include <string.h>

#define NUMBERS 60

/* Text length, word count, number sum and text hash, from grt_expected.py */
#define EXPECTED_LENGTH 483
#define EXPECTED_WORDS NUMBERS
#define EXPECTED_SUM 555993770ULL
#define EXPECTED_HASH 0x32a308dau

static char text[1024];
static char copy[1024];

static int unsigned_to_text(uint64_t value, char *out)
{
  char digits[24];
  int count = 0;
  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value != 0);
  for (int index = 0; index < count; index++)
    out[index] = digits[count - 1 - index];
  out[count] = '\0';
  return count;
}

static void reverse(char *string)
{
  char *end = string + strlen(string) - 1;
  while (string < end) {
    char value = *string;
    *string++ = *end;
    *end-- = value;
  }
}

static void to_upper(char *string)
{
  for (; *string; string++)
    if (*string >= 'a' && *string <= 'z')
      *string = (char)(*string - 'a' + 'A');
}

static int is_palindrome(const char *string)
{
  const char *end = string + strlen(string) - 1;
  while (string < end)
    if (*string++ != *end--)
      return 0;
  return 1;
}

/* Count the words and add up the numbers among them */
static int scan_numbers(const char *string, uint64_t *sum)
{
  int words = 0;
  *sum = 0;
  while (*string) {
    while (*string == ' ')
      string++;
    if (!*string)
      break;
    uint64_t value = 0;
    while (*string >= '0' && *string <= '9')
      value = value * 10 + (uint64_t)(*string++ - '0');
    while (*string && *string != ' ')
      string++;
    *sum += value;
    words++;
  }
  return words;
}

static uint32_t hash_text(const char *string)
{
  uint32_t hash = 5381;
  while (*string)
    hash = hash * 33 + (uint8_t)*string++;
  return hash;
}

int main(void)
{
  /* Build a line of numbers joined by spaces */
  char *end = text;
  for (uint64_t index = 0; index < NUMBERS; index++) {
    if (index != 0)
      *end++ = ' ';
    end += unsigned_to_text(index * index * 7919 + 13, end);
  }
  if (strlen(text) != EXPECTED_LENGTH)
    return 1;

  uint64_t sum;
  if (scan_numbers(text, &sum) != EXPECTED_WORDS || sum != EXPECTED_SUM)
    return 2;
  if (hash_text(text) != EXPECTED_HASH)
    return 3;

  /* Reverse a copy twice */
  strcpy(copy, text);
  reverse(copy);
  if (strcmp(copy, text) == 0 || copy[0] != text[strlen(text) - 1])
    return 4;
  reverse(copy);
  if (strcmp(copy, text) != 0 || memcmp(copy, text, sizeof text) != 0)
    return 5;

  /* Case, search and palindromes */
  char word[24];
  strcpy(word, "rename");
  strcat(word, " six wide");
  to_upper(word);
  if (strcmp(word, "RENAME SIX WIDE") != 0 || strncmp(word, "RENAMED", 6) != 0)
    return 6;
  if (strchr(word, 'X') != word + 9 || strchr(word, 'x') != 0)
    return 7;
  if (!is_palindrome("step on no pets") || is_palindrome("step on a pet"))
    return 8;

  /* Fill and compare blocks */
  memset(copy, 'z', 100);
  memcpy(copy + 100, copy, 100);
  for (int index = 0; index < 200; index++)
    if (copy[index] != 'z')
      return 9;
  return 0;
}
