/* Register header test */

#include <stdio.h>
#include <stdarg.h>
#include "svdpi.h"
#include "../../include/spt_regs.h"

/* Tasks and functions of the testbench */
extern int axil_write(int addr, int data, int *resp);
extern int axil_read(int addr, int *data, int *resp);
extern int wait_blocks(int blocks);
extern int samples_on(void);
extern int sv_value(const char *name);
extern int sv_code_word(int word);
extern int sv_sec_word(int word);
extern void c_note(const char *msg);

static int errors;

static void note(const char *fmt, ...)
{
  char line[256];
  va_list args;
  va_start(args, fmt);
  vsnprintf(line, sizeof line, fmt, args);
  va_end(args);
  c_note(line);
}

static void expect(int ok, const char *fmt, ...)
{
  char line[256];
  va_list args;
  if (ok)
    return;
  va_start(args, fmt);
  vsnprintf(line, sizeof line, fmt, args);
  va_end(args);
  errors++;
  note("FAIL %s", line);
}

static void wr(unsigned addr, unsigned data)
{
  int resp;
  axil_write((int)addr, (int)data, &resp);
  expect(resp == 0, "write %05x: response %d", addr, resp);
}

static unsigned rd(unsigned addr)
{
  int data, resp;
  axil_read((int)addr, &data, &resp);
  expect(resp == 0, "read %05x: response %d", addr, resp);
  return (unsigned)data;
}

/* Coefficient word of a set, from its mantissa and shift */
static unsigned coef(const char *set, unsigned index)
{
  char name[32];
  unsigned mant, shift;
  snprintf(name, sizeof name, "%s_mant_%u", set, index);
  mant = (unsigned)sv_value(name);
  snprintf(name, sizeof name, "%s_shift_%u", set, index);
  shift = (unsigned)sv_value(name);
  return SPT_FIELD_SET(SPT_COEF_MANT, mant) | SPT_FIELD_SET(SPT_COEF_SHIFT, shift);
}

int spt_c_header_main(int *result)
{
  unsigned chan, value, status, lock, code_words, sec_words, start, build;
  unsigned cn0;

  errors = 0;
  chan = (unsigned)sv_value("channel");

  /* Identify the block */
  value = rd(SPT_VERSION);
  expect(value == SPT_VERSION_RESET && value == 0x00010100u, "VERSION %08x", value);
  build = rd(SPT_BUILD);
  expect(SPT_FIELD_GET(SPT_BUILD_NUM_ENGINES, build) == (unsigned)sv_value("num_engines"),
         "BUILD %08x: NUM_ENGINES", build);
  expect(SPT_FIELD_GET(SPT_BUILD_VEVL_ENABLE, build) == (unsigned)sv_value("vevl_enable"),
         "BUILD %08x: VEVL_ENABLE", build);
  expect(SPT_FIELD_GET(SPT_BUILD_SECONDARY_ENABLE, build) == (unsigned)sv_value("secondary_enable"),
         "BUILD %08x: SECONDARY_ENABLE", build);
  expect((build & ~(SPT_BUILD_NUM_ENGINES_MASK | SPT_BUILD_VEVL_ENABLE_MASK | SPT_BUILD_SECONDARY_ENABLE_MASK)) == 0,
         "BUILD %08x: unlisted bits set", build);
  note("VERSION %08x, BUILD %08x", value, build);
  status = rd(SPT_CHAN_ADDR(chan, SPT_CH_STATUS));
  expect(status == SPT_CH_STATUS_RESET, "channel %u STATUS %08x after reset", chan, status);
  value = rd(SPT_CHAN_ADDR(chan, SPT_CH_LOCK_STATUS));
  expect(value == SPT_CH_LOCK_STATUS_RESET, "channel %u LOCK_STATUS %08x after reset", chan, value);

  /* Configuration words */
  wr(SPT_CHAN_ADDR(chan, SPT_CH_MODE), SPT_FIELD_SET(SPT_CH_MODE_PILOT, sv_value("pilot")));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_CODE),
     SPT_FIELD_SET(SPT_CH_CODE_CODE_LEN, sv_value("code_len")) |
     SPT_FIELD_SET(SPT_CH_CODE_EPOCH_LEN, sv_value("epoch_len")));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_INTEG),
     SPT_FIELD_SET(SPT_CH_INTEG_INTEG_EPOCHS, sv_value("integ_epochs")) |
     SPT_FIELD_SET(SPT_CH_INTEG_EPOCHS_PER_CODE, sv_value("epochs_per_code")) |
     SPT_FIELD_SET(SPT_CH_INTEG_SEC_LEN, sv_value("sec_len")));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_SPACING), (unsigned)sv_value("spacing"));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_CODE_NOMINAL), (unsigned)sv_value("code_nominal"));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_AID), SPT_FIELD_SET(SPT_CH_AID_SCALE, sv_value("aid_scale")));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_KAPPA), 0u);
  wr(SPT_CHAN_ADDR(chan, SPT_CH_MON0),
     SPT_FIELD_SET(SPT_CH_MON0_SIG_THR, sv_value("sig_thr")) |
     SPT_FIELD_SET(SPT_CH_MON0_AVG_SHIFT, sv_value("avg_shift")) |
     SPT_FIELD_SET(SPT_CH_MON0_LOCK_ON, sv_value("lock_on")) |
     SPT_FIELD_SET(SPT_CH_MON0_LOCK_OFF, sv_value("lock_off")));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_MON1), SPT_FIELD_SET(SPT_CH_MON1_PLI_THR, sv_value("pli_thr")));
  for (unsigned k = 0; k < 7u; k++) {
    wr(SPT_CHAN_ADDR(chan, SPT_CH_COEF(SPT_CH_COEF_TRACK, k)), coef("track", k));
    wr(SPT_CHAN_ADDR(chan, SPT_CH_COEF(SPT_CH_COEF_WIDE, k)), coef("wide", k));
  }
  wr(SPT_MON_ADDR(chan, SPT_MON_MON2),
     SPT_FIELD_SET(SPT_MON_MON2_ENERGY_THR, 8u) | SPT_FIELD_SET(SPT_MON_MON2_WD_THR, 12u) |
     SPT_FIELD_SET(SPT_MON_MON2_WD_LIMIT, 3u) | SPT_FIELD_SET(SPT_MON_MON2_SLIP_THR, 51u));
  wr(SPT_MON_ADDR(chan, SPT_MON_REC0),
     SPT_FIELD_SET(SPT_MON_REC0_STEP, 12288u) | SPT_FIELD_SET(SPT_MON_REC0_COUNT, 17u) |
     SPT_FIELD_SET(SPT_MON_REC0_DWELL, 2u) | SPT_FIELD_SET(SPT_MON_REC0_MAX_FAIL, 3u));
  wr(SPT_MON_ADDR(chan, SPT_MON_REC1),
     SPT_FIELD_SET(SPT_MON_REC1_WAIT, 40u) | SPT_FIELD_SET(SPT_MON_REC1_LOCK_HOLD, 10u) |
     SPT_FIELD_SET(SPT_MON_REC1_RAMP_HOLD, 4u));
  wr(SPT_MON_ADDR(chan, SPT_MON_MON3),
     SPT_FIELD_SET(SPT_MON_MON3_NBW, sv_value("nbw")) |
     SPT_FIELD_SET(SPT_MON_MON3_CN0_OFFSET, (unsigned)sv_value("cn0_offset") & 0xFFFFu));
  value = rd(SPT_MON_ADDR(chan, SPT_MON_MON3));
  expect(SPT_FIELD_GET(SPT_MON_MON3_NBW, value) == (unsigned)sv_value("nbw") &&
         SPT_FIELD_GET(SPT_MON_MON3_CN0_OFFSET, value) == ((unsigned)sv_value("cn0_offset") & 0xFFFFu),
         "MON3 %08x read back", value);
  value = rd(SPT_MON_ADDR(chan, SPT_MON_REC0));
  expect(SPT_FIELD_GET(SPT_MON_REC0_COUNT, value) == 17u, "REC0 %08x read back", value);

  /* Commit: generation 1 on an idle channel, which is never busy */
  wr(SPT_CHAN_ADDR(chan, SPT_CH_COMMAND), SPT_FIELD_SET(SPT_CH_COMMAND_OP, SPT_CMD_COMMIT));
  status = rd(SPT_CHAN_ADDR(chan, SPT_CH_STATUS));
  expect(SPT_FIELD_GET(SPT_CH_STATUS_GEN, status) == 1u && !SPT_FIELD_GET(SPT_CH_STATUS_RUNNING, status) &&
         !SPT_FIELD_GET(SPT_CH_STATUS_COMMIT_BUSY, status),
         "STATUS %08x after COMMIT", status);

  /* Code RAM: spreading code, then the secondary code */
  code_words = ((unsigned)sv_value("code_len") + 31u) / 32u;
  for (unsigned j = 0; j < code_words; j++)
    wr(SPT_CODE_ADDR(chan, j), (unsigned)sv_code_word((int)j));
  sec_words = ((unsigned)sv_value("sec_len") + 31u) / 32u;
  for (unsigned j = 0; j < sec_words; j++)
    wr(SPT_SEC_ADDR(chan, j), (unsigned)sv_sec_word((int)j));
  value = rd(SPT_CODE_ADDR(chan, 0));
  expect(value == (unsigned)sv_code_word(0), "code word 0 reads %08x", value);

  /* Handover and START */
  start = (unsigned)sv_value("ho_start");
  wr(SPT_CHAN_ADDR(chan, SPT_CH_HO_START), start);
  wr(SPT_CHAN_ADDR(chan, SPT_CH_HO_CHIP),
     SPT_FIELD_SET(SPT_CH_HO_CHIP_CHIP, sv_value("ho_chip")) |
     SPT_FIELD_SET(SPT_CH_HO_CHIP_ECHIP, sv_value("ho_echip")));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_HO_FRAC), (unsigned)sv_value("ho_frac"));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_HO_CODE_RATE), (unsigned)sv_value("ho_code_rate"));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_HO_PHASE), (unsigned)sv_value("ho_phase"));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_HO_CARRIER_RATE), (unsigned)sv_value("ho_carrier_rate"));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_HO_COUNTS),
     SPT_FIELD_SET(SPT_CH_HO_COUNTS_ECOUNT, sv_value("ho_ecount")) |
     SPT_FIELD_SET(SPT_CH_HO_COUNTS_SEC, sv_value("ho_sec")));
  wr(SPT_CHAN_ADDR(chan, SPT_CH_COMMAND), SPT_FIELD_SET(SPT_CH_COMMAND_OP, SPT_CMD_START));
  status = rd(SPT_CHAN_ADDR(chan, SPT_CH_STATUS));
  expect(SPT_FIELD_GET(SPT_CH_STATUS_RUNNING, status) == 1u && SPT_FIELD_GET(SPT_CH_STATUS_SESSION, status) == 1u &&
         SPT_FIELD_GET(SPT_CH_STATUS_GEN, status) == 1u,
         "STATUS %08x after START", status);
  note("channel %u started for block %u: STATUS %08x", chan, start, status);

  /* Measurements */
  wr(SPT_MEAS_PERIOD, (unsigned)sv_value("meas_period"));
  wr(SPT_MEAS_FIRST_LO, (unsigned)sv_value("meas_first"));
  wr(SPT_MEAS_FIRST_HI, 0u);
  wr(SPT_MEAS_CONTROL, SPT_FIELD_SET(SPT_MEAS_CONTROL_ENABLE, 1u));
  value = rd(SPT_MEAS_PERIOD);
  expect(value == (unsigned)sv_value("meas_period"), "MEAS_PERIOD reads %u", value);

  /* Samples flow; the loops close */
  wr(SPT_CONTROL, SPT_FIELD_SET(SPT_CONTROL_INTAKE_EN, 1u));
  samples_on();
  wait_blocks(sv_value("run_blocks"));
  value = rd(SPT_FILL_BLOCK);
  expect(value > start, "FILL_BLOCK %u, started at %u", value, start);
  status = rd(SPT_CHAN_ADDR(chan, SPT_CH_STATUS));
  expect(SPT_FIELD_GET(SPT_CH_STATUS_RUNNING, status) == 1u && SPT_FIELD_GET(SPT_CH_STATUS_CAUSE, status) == SPT_CAUSE_NONE,
         "STATUS %08x while tracking", status);
  lock = rd(SPT_CHAN_ADDR(chan, SPT_CH_LOCK_STATUS));
  cn0 = SPT_FIELD_GET(SPT_CH_LOCK_STATUS_CN0, lock);
  expect(SPT_FIELD_GET(SPT_CH_LOCK_STATUS_CODE_LOCK, lock) && SPT_FIELD_GET(SPT_CH_LOCK_STATUS_CARRIER_LOCK, lock),
         "LOCK_STATUS %08x: no lock", lock);
  expect(!SPT_FIELD_GET(SPT_CH_LOCK_STATUS_SIDE_PEAK, lock) && !SPT_FIELD_GET(SPT_CH_LOCK_STATUS_RECOVERY, lock),
         "LOCK_STATUS %08x: side peak or recovery on a BPSK-R channel", lock);
  expect(cn0 >= (unsigned)sv_value("cn0_min") * 256u && cn0 <= (unsigned)sv_value("cn0_max") * 256u,
         "LOCK_STATUS C/N0 %u.%02u dB-Hz", cn0 / 256u, (cn0 % 256u) * 100u / 256u);
  note("block %u: STATUS %08x, LOCK_STATUS %08x, C/N0 %u.%02u dB-Hz", value, status, lock, cn0 / 256u,
       (cn0 % 256u) * 100u / 256u);

  /* STOP: idle at the next context load, with a new session */
  wr(SPT_CHAN_ADDR(chan, SPT_CH_COMMAND), SPT_FIELD_SET(SPT_CH_COMMAND_OP, SPT_CMD_STOP));
  wait_blocks(2);
  status = rd(SPT_CHAN_ADDR(chan, SPT_CH_STATUS));
  expect(!SPT_FIELD_GET(SPT_CH_STATUS_RUNNING, status) && SPT_FIELD_GET(SPT_CH_STATUS_SESSION, status) == 2u,
         "STATUS %08x after STOP", status);
  value = rd(SPT_IRQ_STATUS);
  expect(value == 0u, "IRQ_STATUS %08x", value);
  note("%d errors", errors);
  *result = errors;
  return 0;
}
