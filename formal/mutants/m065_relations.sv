// Record relations of mutant m065

package m065_relations;

  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;

  // Decision records that differ at most in the fields the Viterbi leaves unset
  function automatic logic decision_alike(jeq_decision_t orig, jeq_decision_t mutant);
    return orig.hdr == mutant.hdr && orig.decided == mutant.decided &&
        (!orig.decided || !orig.hdr.last) &&
        (!orig.decided || orig.bits == mutant.bits && orig.ideal == mutant.ideal) &&
        (orig.hdr.last || orig.y == mutant.y && orig.out == mutant.out) &&
        (!orig.hdr.last || orig.end_state == mutant.end_state);
  endfunction

  // Framing records that differ at most in the fields no later stage reads
  function automatic logic record_alike(frame_rec_t orig, frame_rec_t mutant);
    logic alike;
    alike = orig.hdr == mutant.hdr && orig.first == mutant.first && orig.tag == mutant.tag &&
        orig.start == mutant.start && orig.count == mutant.count &&
        orig.error_lanes == mutant.error_lanes && orig.close == mutant.close &&
        orig.flags == mutant.flags && orig.found == mutant.found &&
        orig.sync_pos == mutant.sync_pos && (orig.count == '0 || orig.out == mutant.out) &&
        (!orig.hdr.last || orig.end_state == mutant.end_state);
    for (int lane = 0; lane < LANES; lane++) begin
      alike &= !orig.error_lanes[lane] || orig.err[lane] == mutant.err[lane];
    end
    return alike;
  endfunction

  // Error records that differ at most in the errors of a record that is not valid
  function automatic logic error_alike(jeq_lms_err_t orig, jeq_lms_err_t mutant);
    return orig.hdr == mutant.hdr && orig.data == mutant.data &&
        (!orig.hdr.valid || orig.err == mutant.err);
  endfunction

  // Reports that differ at most in the end state while no report is valid
  function automatic logic report_alike(logic valid, jeq_report_t orig, jeq_report_t mutant);
    return orig.tag == mutant.tag && orig.flags == mutant.flags && orig.found == mutant.found &&
        orig.sync_pos == mutant.sync_pos && orig.sse == mutant.sse &&
        (!valid || orig.end_state == mutant.end_state);
  endfunction

endpackage
