// Cooperative runtime that lets C firmware call dvk_wr and dvk_rd
#include <dlfcn.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <ucontext.h>

#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "tb_fw.h"

// request kinds, same encoding as tb_top.sv
enum {
  REQ_DONE = 0,
  REQ_WR = 1,
  REQ_RD = 2,
  REQ_WAIT = 3,
  REQ_RST = 4,
  REQ_ADC = 5,
  REQ_QUERY = 6,
  REQ_SET = 7,
  REQ_LIMIT = 8
};

static const size_t FW_STACK_BYTES = 8u << 20;

static ucontext_t tb_context;
static ucontext_t fw_context;
static void *fw_stack;
static void (*fw_entry)(void);
static int fw_finished;

static int req_kind;
static uint32_t req_arg[3];
static uint32_t rsp_data;
static int rsp_status;
static int apb_status;

static int fw_error_count;
static std::string plusarg_text;

// Control moves to the testbench here and comes back with the response.
static void fw_request(int kind, uint32_t a0, uint32_t a1, uint32_t a2) {
  req_kind = kind;
  req_arg[0] = a0;
  req_arg[1] = a1;
  req_arg[2] = a2;
  swapcontext(&fw_context, &tb_context);
}

static void fw_trampoline(void) {
  fw_entry();
  fw_finished = 1;
  fflush(stdout);
  fw_request(REQ_DONE, (uint32_t)fw_error_count, 0, 0);
}

extern "C" int tb_fw_load(const char *path) {
  void *handle = dlopen(path, RTLD_NOW | RTLD_LOCAL);
  if (!handle) {
    printf("tb_fw: %s\n", dlerror());
    return -1;
  }
  fw_entry = (void (*)(void))dlsym(handle, "fw_main");
  if (!fw_entry) {
    printf("tb_fw: no fw_main in %s\n", path);
    return -1;
  }
  fw_stack = malloc(FW_STACK_BYTES);
  getcontext(&fw_context);
  fw_context.uc_stack.ss_sp = fw_stack;
  fw_context.uc_stack.ss_size = FW_STACK_BYTES;
  fw_context.uc_link = &tb_context;
  makecontext(&fw_context, fw_trampoline, 0);
  return 0;
}

// Resume the firmware with the response to its last request and run it to
// the next one. After REQ_DONE the firmware is never resumed again.
extern "C" void tb_fw_next(int data, int status, int *kind, int *arg0, int *arg1, int *arg2) {
  rsp_data = (uint32_t)data;
  rsp_status = status;
  if (fw_finished) {
    *kind = REQ_DONE;
    *arg0 = fw_error_count;
    *arg1 = 0;
    *arg2 = 0;
    return;
  }
  swapcontext(&tb_context, &fw_context);
  fflush(stdout);
  *kind = req_kind;
  *arg0 = (int)req_arg[0];
  *arg1 = (int)req_arg[1];
  *arg2 = (int)req_arg[2];
}

// firmware side
extern "C" void dvk_wr(uint32_t addr, uint32_t data) {
  fw_request(REQ_WR, addr, data, 0);
  apb_status = rsp_status;
}

extern "C" uint32_t dvk_rd(uint32_t addr) {
  fw_request(REQ_RD, addr, 0, 0);
  apb_status = rsp_status;
  return rsp_data;
}

extern "C" int tb_apb_status(void) { return apb_status; }

extern "C" void tb_apb_wait_limit(uint32_t clocks) { fw_request(REQ_LIMIT, clocks, 0, 0); }

extern "C" void tb_wait(uint32_t clocks) { fw_request(REQ_WAIT, clocks, 0, 0); }

extern "C" void tb_rst(int level) { fw_request(REQ_RST, (uint32_t)level, 0, 0); }

extern "C" void tb_adc(int source, uint32_t amplitude) {
  fw_request(REQ_ADC, (uint32_t)source, amplitude, 0);
}

extern "C" uint32_t tb_query(int what) {
  fw_request(REQ_QUERY, (uint32_t)what, 0, 0);
  return rsp_data;
}

extern "C" void tb_set(int what, uint32_t value) { fw_request(REQ_SET, (uint32_t)what, value, 0); }

extern "C" const char *tb_plusarg_str(const char *name) {
  std::string key = std::string(name) + "=";
  const char *match = Verilated::threadContextp()->commandArgsPlusMatch(key.c_str());
  if (!match || !match[0]) return NULL;
  plusarg_text = std::string(match).substr(key.size() + 1);
  return plusarg_text.c_str();
}

extern "C" uint32_t tb_plusarg(const char *name, uint32_t fallback) {
  const char *text = tb_plusarg_str(name);
  if (!text) return fallback;
  return (uint32_t)strtoul(text, NULL, 0);
}

extern "C" void tb_note(const char *format, ...) {
  va_list args;
  va_start(args, format);
  printf("fw: ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
}

extern "C" void tb_error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  printf("fw ERROR: ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
  fw_error_count++;
}

// a failed check of the sequence's own, by name, which the recipe fails on
extern "C" void tb_check_failed(const char *check, const char *format, ...) {
  va_list args;
  va_start(args, format);
  printf("FAIL %s: ", check);
  vprintf(format, args);
  printf("\n");
  va_end(args);
}

extern "C" int tb_errors(void) { return fw_error_count; }
