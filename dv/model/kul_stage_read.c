// Stage trace lookup for the testbench monitor over DPI-C
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kul_dpi.h"
#include "kul_stage.h"

typedef struct {
  long long key;
  const char *line;
} slot_t;

typedef struct {
  char *text;
  slot_t *slot;
  long slots;
  long lines;
  // The last line parsed, split into fields
  long long parsed_key;
  char *scratch;
  long scratch_size;
  char **name;
  char **value;
  int fields;
  int field_cap;
} stage_table_t;

static stage_table_t tables[KUL_STAGES];

static long long line_key(int pic, int addr) { return ((long long)pic << 32) | (unsigned)addr; }

static long slot_of(const stage_table_t *t, long long key) {
  unsigned long long h = (unsigned long long)key * 0x9E3779B97F4A7C15ULL;
  long at = (long)(h % (unsigned long long)t->slots);
  while (t->slot[at].line && t->slot[at].key != key) at = (at + 1) % t->slots;
  return at;
}

static void table_free(stage_table_t *t) {
  free(t->text);
  free(t->slot);
  free(t->scratch);
  free(t->name);
  free(t->value);
  memset(t, 0, sizeof(*t));
}

static int table_load(stage_table_t *t, const char *path) {
  FILE *f = fopen(path, "rb");
  if (!f) return -1;
  fseek(f, 0, SEEK_END);
  long size = ftell(f);
  fseek(f, 0, SEEK_SET);
  t->text = (char *)malloc((size_t)size + 1);
  if (fread(t->text, 1, (size_t)size, f) != (size_t)size) size = 0;
  fclose(f);
  t->text[size] = 0;

  long count = 0;
  for (long i = 0; i < size; i++) count += t->text[i] == '\n';
  t->slots = 2 * count + 17;
  t->slot = (slot_t *)calloc((size_t)t->slots, sizeof(slot_t));
  t->parsed_key = -1;

  // Index every line by picture and address; a later line for the same key wins
  char *line = t->text;
  while (*line) {
    char *end = strchr(line, '\n');
    if (end) *end = 0;
    int pic, addr;
    if (sscanf(line, "%d %d", &pic, &addr) == 2) {
      long at = slot_of(t, line_key(pic, addr));
      if (!t->slot[at].line) t->lines++;
      t->slot[at].key = line_key(pic, addr);
      t->slot[at].line = line;
    }
    if (!end) break;
    line = end + 1;
  }
  return 0;
}

static stage_table_t *table_named(const char *stage) {
  for (int k = 0; k < KUL_STAGES; k++)
    if (!strcmp(stage, kul_stage_name(k))) return tables[k].text ? &tables[k] : NULL;
  return NULL;
}

static const char *line_of(stage_table_t *t, int pic, int addr) {
  long at = slot_of(t, line_key(pic, addr));
  return t->slot[at].line;
}

// Field value of one line, NULL when the line or the field is absent
static const char *field(const char *stage, int pic, int addr, const char *key) {
  stage_table_t *t = table_named(stage);
  if (!t) return NULL;
  long long k = line_key(pic, addr);
  if (t->parsed_key != k) {
    const char *line = line_of(t, pic, addr);
    if (!line) return NULL;
    long n = (long)strlen(line) + 1;
    if (n > t->scratch_size) {
      t->scratch = (char *)realloc(t->scratch, (size_t)n);
      t->scratch_size = n;
    }
    memcpy(t->scratch, line, (size_t)n);
    t->fields = 0;
    for (char *word = strtok(t->scratch, " "); word; word = strtok(NULL, " ")) {
      char *eq = strchr(word, '=');
      if (!eq) continue;
      *eq = 0;
      if (t->fields == t->field_cap) {
        t->field_cap = t->field_cap ? 2 * t->field_cap : 256;
        t->name = (char **)realloc(t->name, sizeof(char *) * (size_t)t->field_cap);
        t->value = (char **)realloc(t->value, sizeof(char *) * (size_t)t->field_cap);
      }
      t->name[t->fields] = word;
      t->value[t->fields] = eq + 1;
      t->fields++;
    }
    t->parsed_key = k;
  }
  for (int i = 0; i < t->fields; i++)
    if (!strcmp(t->name[i], key)) return t->value[i];
  return NULL;
}

int kul_trace_load(const char *dir) {
  char path[4096];
  int loaded = 0;
  for (int k = 0; k < KUL_STAGES; k++) {
    table_free(&tables[k]);
    snprintf(path, sizeof(path), "%s/stage_%s.txt", dir, kul_stage_name(k));
    if (table_load(&tables[k], path) == 0) loaded++;
  }
  return loaded;
}

int kul_trace_lines(const char *stage) {
  stage_table_t *t = table_named(stage);
  return t ? (int)t->lines : -1;
}

int kul_trace_has(const char *stage, int pic, int addr) {
  stage_table_t *t = table_named(stage);
  return t && line_of(t, pic, addr) != NULL;
}

int kul_trace_int(const char *stage, int pic, int addr, const char *key, int *value) {
  const char *v = field(stage, pic, addr, key);
  *value = 0;
  if (!v) return -1;
  if (v[0] == 'x') return 0;
  *value = (int)strtol(v, NULL, 10);
  return 1;
}

int kul_trace_list(const char *stage, int pic, int addr, const char *key, int values[32],
                   char known[32]) {
  const char *v = field(stage, pic, addr, key);
  int count = 0;
  memset(values, 0, 32 * sizeof(int));
  memset(known, 0, 32);
  if (!v) return -1;
  while (*v && count < 32) {
    if (*v == 'x') {
      v++;
    } else {
      char *end;
      values[count] = (int)strtol(v, &end, 10);
      known[count] = 1;
      v = end;
    }
    count++;
    if (*v != ',') break;
    v++;
  }
  return count;
}

int kul_trace_hex(const char *stage, int pic, int addr, const char *key, char data[512],
                  char known[512]) {
  const char *v = field(stage, pic, addr, key);
  int count = 0;
  memset(data, 0, 512);
  memset(known, 0, 512);
  if (!v) return -1;
  while (v[0] && v[1] && count < 512) {
    if (v[0] != 'x') {
      char pair[3] = {v[0], v[1], 0};
      data[count] = (char)strtol(pair, NULL, 16);
      known[count] = 1;
    }
    count++;
    v += 2;
  }
  return count;
}
