-F cay_acl.f
-GSrcTrieEn=0
-GPortRangeEn=0
-GCountersEn=0
