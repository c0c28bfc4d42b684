/* Single-bit upsets written into design state through VPI */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "vpi_user.h"

#ifdef __cplusplus
extern "C" {
#endif

#ifndef VM_VPI
#define VM_VPI 0
#endif

#define MAX_CLASS 16

typedef struct {
  char       kind[MAX_CLASS];
  char      *name;
  vpiHandle  handle;
  int        width;
} upset_target_t;

static upset_target_t *targets;
static int target_count;

#if VM_VPI

static void read_vector(vpiHandle handle, s_vpi_value *value)
{
  value->format = vpiVectorVal;
  vpi_get_value(handle, value);
}

/* Loads "class path" lines and resolves every path under the given scope. Returns the
   number of targets, or minus the number of paths that could not be resolved. */
int sae_upset_load(const char *file, const char *scope)
{
  char line[1024];
  int missing = 0;
  FILE *list = fopen(file, "r");
  if (!list) {
    printf("upset: cannot open target list %s\n", file);
    return -1;
  }
  target_count = 0;
  while (fgets(line, sizeof line, list)) {
    char kind[MAX_CLASS + 1];
    char path[900];
    char full[1000];
    vpiHandle handle;
    if (line[0] == '#' || sscanf(line, "%16s %899s", kind, path) != 2)
      continue;
    snprintf(full, sizeof full, "%s.%s", scope, path);
    handle = vpi_handle_by_name(full, NULL);
    if (!handle) {
      if (missing < 20)
        printf("upset: no handle for %s\n", full);
      missing++;
      continue;
    }
    targets = (upset_target_t *)realloc(targets, (size_t)(target_count + 1) * sizeof *targets);
    strncpy(targets[target_count].kind, kind, MAX_CLASS - 1);
    targets[target_count].kind[MAX_CLASS - 1] = 0;
    targets[target_count].name = (char *)malloc(strlen(path) + 1);
    strcpy(targets[target_count].name, path);
    targets[target_count].handle = handle;
    targets[target_count].width = vpi_get(vpiSize, handle);
    target_count++;
  }
  fclose(list);
  return missing ? -missing : target_count;
}

int sae_upset_total(void)
{
  return target_count;
}

const char *sae_upset_kind(int index)
{
  return targets[index].kind;
}

const char *sae_upset_name(int index)
{
  return targets[index].name;
}

int sae_upset_width(int index)
{
  return targets[index].width;
}

int sae_upset_bit(int index, int bit)
{
  s_vpi_value value;
  read_vector(targets[index].handle, &value);
  return (int)((value.value.vector[bit / 32].aval >> (bit % 32)) & 1u);
}

int sae_upset_word(int index, int word)
{
  s_vpi_value value;
  if (word < 0 || word >= (targets[index].width + 31) / 32)
    return 0;
  read_vector(targets[index].handle, &value);
  return (int)value.value.vector[word].aval;
}

/* Inverts one bit and reads it back. Returns 1 when the new value took. */
int sae_upset_flip(int index, int bit)
{
  s_vpi_value value;
  s_vpi_vecval *words;
  int count = (targets[index].width + 31) / 32;
  int before;
  if (bit < 0 || bit >= targets[index].width)
    return 0;
  read_vector(targets[index].handle, &value);
  words = (s_vpi_vecval *)malloc((size_t)count * sizeof *words);
  memcpy(words, value.value.vector, (size_t)count * sizeof *words);
  before = (int)((words[bit / 32].aval >> (bit % 32)) & 1u);
  words[bit / 32].aval ^= 1u << (bit % 32);
  value.format = vpiVectorVal;
  value.value.vector = words;
  vpi_put_value(targets[index].handle, &value, NULL, vpiNoDelay);
  free(words);
  return sae_upset_bit(index, bit) != before;
}

#else

/* Builds without --vpi cannot reach design state, so every upset run fails there */
int sae_upset_load(const char *file, const char *scope)
{
  (void)file;
  (void)scope;
  printf("upset: this build has no VPI\n");
  return -1;
}

int sae_upset_total(void) { return 0; }
const char *sae_upset_kind(int index) { (void)index; return ""; }
const char *sae_upset_name(int index) { (void)index; return ""; }
int sae_upset_width(int index) { (void)index; return 0; }
int sae_upset_bit(int index, int bit) { (void)index; (void)bit; return 0; }
int sae_upset_word(int index, int word) { (void)index; (void)word; return 0; }
int sae_upset_flip(int index, int bit) { (void)index; (void)bit; return 0; }

#endif

#ifdef __cplusplus
}
#endif
