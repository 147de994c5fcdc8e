tjw_tokenizer.v
tjw_tokenizer_ends.v
