// Counts of the corner cases of the test plan, kept by the cover module of each engine
package nv_tb_corner_pkg;

  typedef enum int {
    CASE_NEW_AND_RETURN_LAST,
    CASE_NEW_AND_RETURN_NOT_LAST,
    CASE_TIMEOUT_AT_BUFFER,
    CASE_TIMEOUT_AT_PIPELINE,
    CASE_TIMER_TAKEN_FULL,
    CASE_SENDER_WRAP,
    CASE_RECEIVER_WRAP,
    CASE_DUPLICATE_AFTER_COMPLETION,
    NUM_CASES
  } nv_tb_case_e;

  // Events each case rests on, which the cover modules must have seen
  typedef enum int {
    SEEN_NOTICE_OR_RETURN,
    SEEN_EXPIRY,
    SEEN_EMPTYING_ACK,
    SEEN_NETWORK_ROOM_GONE,
    SEEN_ACK_AT_S2,
    SEEN_PACKET,
    SEEN_DUPLICATE,
    NUM_SEEN
  } nv_tb_seen_e;

  int unsigned probes;  // cover modules bound
  int unsigned hits[NUM_CASES];
  int unsigned seen[NUM_SEEN];

  function automatic string case_name(nv_tb_case_e which);
    case (which)
      CASE_NEW_AND_RETURN_LAST:        return "new and returning event of one QP, ret_last set";
      CASE_NEW_AND_RETURN_NOT_LAST:    return "new and returning event of one QP, ret_last clear";
      CASE_TIMEOUT_AT_BUFFER:          return "expiry and emptying ACK of one QP offered to the event buffer together";
      CASE_TIMEOUT_AT_PIPELINE:        return "expiry of a QP offered while its emptying ACK is in pipeline S2";
      CASE_TIMER_TAKEN_FULL:           return "timer event taken with the network room of the event buffer gone";
      CASE_SENDER_WRAP:                return "ACK read with snd_nxt wrapped past 2^24 and snd_una not";
      CASE_RECEIVER_WRAP:              return "placement took PSN 2^24 - 1 and then PSN 0 of one QP";
      CASE_DUPLICATE_AFTER_COMPLETION: return "duplicate judged after its message's completion marker";
      default:                         return "unknown case";
    endcase
  endfunction

endpackage
