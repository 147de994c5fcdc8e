tjw_tokenizer.v
