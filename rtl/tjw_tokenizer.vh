// Section columns of the tokenizer, included inside its modules

// Bit of a per-section vector that applies to a byte's section, 0 for SEP and
// DROP. A DELIM_CLASS entry has a HOST column of its own in bit 5.
function section_bit;
  input [`TJW_SEC_W-1:0] section;
  input [`TJW_DELIM_W-1:0] columns;
  begin
    case (section)
      `TJW_SEC_LINE:  section_bit = columns[`TJW_MASK_LINE];
      `TJW_SEC_URI:   section_bit = columns[`TJW_MASK_URI];
      `TJW_SEC_QUERY: section_bit = columns[`TJW_MASK_QUERY];
      `TJW_SEC_HDR:   section_bit = columns[`TJW_MASK_HDR];
      `TJW_SEC_BODY:  section_bit = columns[`TJW_MASK_BODY];
      `TJW_SEC_HOST:  section_bit = columns[`TJW_DELIM_HOST];
      default:        section_bit = 1'b0;
    endcase
  end
endfunction

// SECTION_MASK or a bigram section mask as columns: HOST takes the HDR bit
function [`TJW_DELIM_W-1:0] host_as_header;
  input [`TJW_MASK_W-1:0] mask;
  begin
    host_as_header = {mask[`TJW_MASK_HDR], mask};
  end
endfunction
