/* Surabaya-HN slice registers */
#ifndef SHN_REGS_H
#define SHN_REGS_H

/* Each slice has a 4 KiB window at SHN_SLICE_BASE(slice) on the APB port.
   Every register is 32 bits wide. */
#define SHN_SLICE_BASE(slice) ((unsigned)(slice) << 12)

/* Identification, read only */
#define SHN_ID              0x000u
#define SHN_ID_MAGIC_SHIFT  16
#define SHN_ID_MAGIC        0x5348u
#define SHN_ID_VERSION_SHIFT 8
#define SHN_ID_VERSION      0x01u
#define SHN_ID_SLICE_MASK   0xffu

/* Build configuration, read only */
#define SHN_CONFIG              0x004u
#define SHN_CONFIG_AGENTS_MASK  0x000000ffu /* caching agents */
#define SHN_CONFIG_TRK_SHIFT    8           /* trackers, 0 means 256 */
#define SHN_CONFIG_TRK_MASK     0x0000ff00u
#define SHN_CONFIG_SETW_SHIFT   16          /* log2 of filter sets */
#define SHN_CONFIG_SETW_MASK    0x001f0000u
#define SHN_CONFIG_SLICES_SHIFT 24          /* slices at the top */
#define SHN_CONFIG_SLICES_MASK  0x0f000000u
#define SHN_CONFIG_PRECISE      0x10000000u /* precise sharer vector */

/* Status, read only */
#define SHN_STATUS                 0x008u
#define SHN_STATUS_INIT_BUSY       0x00000001u /* initialization sweep running */
#define SHN_STATUS_FLUSH_BUSY      0x00000002u /* a flush runs */
#define SHN_STATUS_FLUSH_DONE      0x00000004u /* the last flush has ended */
#define SHN_STATUS_OFFB_BUSY       0x00000008u /* an offboarding runs */
#define SHN_STATUS_OFFB_DONE       0x00000010u /* the last offboarding has ended */
#define SHN_STATUS_OFFB_STEP_SHIFT 8
#define SHN_STATUS_OFFB_STEP_MASK  0x00000700u
#define SHN_OFFB_STEP_NONE         0u /* no offboarding runs */
#define SHN_OFFB_STEP_DRAIN_READS  1u /* agent's reads, retries and grants */
#define SHN_OFFB_STEP_SWEEP        2u /* filter sweep */
#define SHN_OFFB_STEP_DRAIN_TRK    3u /* trackers and evictions */
#define SHN_OFFB_STEP_DRAIN_SNOOPS 4u /* snoops sent to the agent */

/* Active-agent mask, one bit per caching agent, reset to all ones */
#define SHN_ACTIVE_LO 0x010u /* agents 31..0 */
#define SHN_ACTIVE_HI 0x014u /* agents 63..32 */

/* Interrupt status (write one to clear) and enable; bits 1 to 9 are the
   error codes, bits 10 and 11 the end of a flush and of an offboarding */
#define SHN_IRQ_STATUS     0x020u
#define SHN_IRQ_ENABLE     0x024u /* reset value SHN_IRQ_ENABLE_RESET */
#define SHN_IRQ_FLUSH_DONE 0x00000400u
#define SHN_IRQ_OFFB_DONE  0x00000800u

/* Error codes */
#define SHN_ERR_SF_SEC         1u /* filter single-bit error, corrected */
#define SHN_ERR_SF_DED         2u /* filter double-bit error, fatal */
#define SHN_ERR_AXI_RRESP      3u /* memory read error */
#define SHN_ERR_AXI_BRESP      4u /* memory write error */
#define SHN_ERR_REQ_SLICE      5u /* request reached the wrong slice */
#define SHN_ERR_REQ_OPCODE     6u /* opcode or atomic fields not allowed */
#define SHN_ERR_REQ_AGENT      7u /* source not allowed to send it */
#define SHN_ERR_RSP_UNEXPECTED 8u /* response matching no expectation */
#define SHN_ERR_FWD_MISSING    9u /* owner lost its line or did not forward */
#define SHN_ERR_CODES          10u

#define SHN_IRQ_ENABLE_RESET 0x000003fcu /* every code but SF_SEC */

/* First error logged since the log was cleared; writing SHN_ERR_LOG_CODE
   clears the log */
#define SHN_ERR_LOG_CODE       0x030u
#define SHN_ERR_LOG_CODE_MASK  0x0000000fu
#define SHN_ERR_LOG_VALID      0x80000000u
#define SHN_ERR_LOG_INFO_LO    0x034u /* info bits 31..0 */
#define SHN_ERR_LOG_INFO_HI    0x038u /* info bits 47..32 */

/* Per-code event counters, 16 bits, saturating, cleared by any write */
#define SHN_ERR_COUNT(code) (0x040u + 4u * (unsigned)(code))

/* Set/way flush: a write starts it, a read returns the last one started.
   Refused with PSLVERR while INIT_BUSY is set, while a flush or an
   offboarding runs, or for a set at or above the filter's set count. */
#define SHN_FLUSH            0x080u
#define SHN_FLUSH_SET_MASK   0x00001fffu
#define SHN_FLUSH_WAY_SHIFT  16
#define SHN_FLUSH_WAY_MASK   0x000f0000u
#define SHN_FLUSH_CMD(set, way) \
  (((unsigned)(set) & SHN_FLUSH_SET_MASK) | \
   (((unsigned)(way) << SHN_FLUSH_WAY_SHIFT) & SHN_FLUSH_WAY_MASK))

/* Offboarding of a caching agent: a write starts it, a read returns the
   last agent. Refused with PSLVERR while INIT_BUSY is set, while a flush or
   an offboarding runs, or for an agent that does not exist or is inactive.
   Writes to SHN_ACTIVE_LO and SHN_ACTIVE_HI are refused while it runs. */
#define SHN_OFFBOARD            0x084u
#define SHN_OFFBOARD_AGENT_MASK 0x0000003fu

/* Log info by code:
   SF_SEC, SF_DED          bits 7..0 way, bits 31..8 set
   AXI_RRESP, AXI_BRESP    byte address of the line
   FWD_MISSING             byte address of the line
   REQ_*                   bits 7..0 txn, 15..8 source node, 19..16 opcode
   RSP_UNEXPECTED          bits 7..0 txn, 15..8 source node, 18..16 opcode,
                           bit 19 set for the DAT channel */

#endif
